interface gly_win_if;

  logic req;
  logic tracking;
  logic withdraw;
  logic pause;
  logic busy;
  logic done;

  modport master(output req, tracking, withdraw, pause, input busy, done);
  modport upd(input req, tracking, withdraw, pause, output busy, done);

endinterface
