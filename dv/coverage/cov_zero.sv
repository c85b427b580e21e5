// coverage counts from the first reset on, not from the random state the model starts in
module mnt_cov_zero (
    input logic rst_ni
);
  import "DPI-C" function void mnt_cov_zero();

  bit done;

  always @(negedge rst_ni)
    if (!done) begin
      done = 1;
      mnt_cov_zero();
    end
endmodule

bind mnt_top mnt_cov_zero u_cov_zero (.rst_ni(rst_ni));
bind mnt_dma mnt_cov_zero u_cov_zero (.rst_ni(rst_ni));
bind mnt_acc_vrd mnt_cov_zero u_cov_zero (.rst_ni(rst_ni));
