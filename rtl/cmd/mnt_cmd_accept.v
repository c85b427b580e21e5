module mnt_cmd_accept (
    bank_i,
    armed_i,
    feeding_i,
    last_issue_i,
    accept_o
);

  localparam integer BANKS = 2;

  input wire bank_i;
  input wire [BANKS-1:0] armed_i;
  input wire [BANKS-1:0] feeding_i;
  input wire last_issue_i;
  output wire accept_o;

  // A verdict is taken for a bank only when its tile has been fed completely, is still being fed
  // in the table and is the older of two such tiles, because only that tile can be decided. The
  // order is that of the issue, which an upset of the tile-end reports cannot change.
  wire other = !bank_i;
  wire other_waits = armed_i[other] && feeding_i[other];

  assign accept_o = armed_i[bank_i] && feeding_i[bank_i] && (!other_waits || (last_issue_i == other));

endmodule
