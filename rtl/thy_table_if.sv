// Table bus from the load port to one table owner

interface thy_table_if;
  import thy_pkg::*;

  logic                  req;
  logic                  we;
  logic [ TBL_IDX_W-1:0] index;
  logic [TBL_DATA_W-1:0] wdata;
  logic [TBL_DATA_W-1:0] rdata;

  modport host(output req, we, index, wdata, input rdata);
  modport owner(input req, we, index, wdata, output rdata);
endinterface
