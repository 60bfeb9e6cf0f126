// Payload read at the merge root, which also frees the slot

interface thy_coin_payload_if;
  import thy_coin_pkg::*;

  logic                read;
  logic [STREAM_W-1:0] stream;
  logic [  SLOT_W-1:0] slot;
  payload_t            data;

  modport src(output read, stream, slot, input data);
  modport dst(input read, stream, slot, output data);
endinterface
