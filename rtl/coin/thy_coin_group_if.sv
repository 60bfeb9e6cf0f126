// Closed group handed to a pair unit

interface thy_coin_group_if;
  import thy_coin_pkg::*;

  logic                           valid;
  logic                           ready;
  logic                           kind;
  logic [MEMBER_W-1:0]            size;
  logic [ GROUP_W-1:0]            count;
  single_t [MAX_GROUP-1:0]        members;

  modport src(output valid, kind, size, count, members, input ready);
  modport dst(input valid, kind, size, count, members, output ready);
endinterface
