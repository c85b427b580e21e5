// injection into the netlist is refused, because its registers carry no names from the RTL
module mnt_tb_inject #(
    parameter integer N = 8
) ();

  task automatic touch(input int s, input int r, input int c, input int a, input bit wr,
                       input logic [31:0] v, output logic [31:0] old, output int bits,
                       output bit ok);
    $error("gate level: no injection site for site %0d", s);
    old  = '0;
    bits = 0;
    ok   = 1'b0;
  endtask

  task automatic corrupt_read(int lane, int bit_index, output logic [31:0] old,
                              output logic [31:0] now);
    $error("gate level: no injection on the bank read port");
    old = '0;
    now = '0;
  endtask

  // the netlist has no bound checkers to switch
  task automatic array_checks(bit on);
  endtask

endmodule
