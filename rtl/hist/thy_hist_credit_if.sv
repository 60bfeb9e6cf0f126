// Records leaving the pipelines, for the input credits

interface thy_hist_credit_if;
  logic reject;
  logic pop;

  modport src(output reject, pop);
  modport dst(input reject, pop);
endinterface
