// Load port handshake with control

interface thy_load_if;
  logic load_ready;
  logic port_busy;

  modport ctrl(output load_ready, input port_busy);
  modport port(input load_ready, output port_busy);
endinterface
