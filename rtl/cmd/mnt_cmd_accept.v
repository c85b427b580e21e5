module mnt_cmd_accept (
    bank_i,
    armed_i,
    feeding_i,
    older_i,
    accept_o
);

  localparam integer BANKS = 2;

  input wire bank_i;
  input wire [BANKS-1:0] armed_i;
  input wire [BANKS-1:0] feeding_i;
  input wire older_i;
  output wire accept_o;

  // a verdict is taken for its bank only when that tile has been fed completely, is still being
  // fed in the table and is the older of the fed tiles, because only that tile can be decided
  assign accept_o = armed_i[bank_i] && feeding_i[bank_i] &&
      (!armed_i[!bank_i] || (older_i == bank_i));

endmodule
