interface gly_win_if;

  logic req;
  logic tracking;
  logic withdraw;
  logic busy;
  logic done;

  modport master(output req, tracking, withdraw, input busy, done);
  modport upd(input req, tracking, withdraw, output busy, done);

endinterface
