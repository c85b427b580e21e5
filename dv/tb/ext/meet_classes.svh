  // first read and first write error response of a layer, at the edge that ends the handshake
  class mnt_err_watch extends mnt_axi_observer;
    tb_time rd_t;
    bit [1:0] rd_resp;
    bit [3:0] rd_id;
    bit [31:0] rd_addr;
    tb_time wr_t;
    bit [1:0] wr_resp;
    bit [31:0] wr_addr;

    // every read beat by address and the first write response, in a run without errors
    tb_time rd_at[bit [31:0]];
    tb_time b_t;

    function void clear();
      rd_t = 0;
      wr_t = 0;
      b_t  = 0;
      rd_at.delete();
    endfunction

    function void on_r(mnt_axi_beat beat);
      if (!rd_at.exists(beat.addr)) rd_at[beat.addr] = $time;
      if (!beat.resp[1] || rd_t != 0) return;
      rd_t = $time;
      rd_resp = beat.resp;
      rd_id = beat.id;
      rd_addr = beat.burst.addr;
    endfunction

    function void on_b(mnt_axi_burst b);
      if (b_t == 0) b_t = $time;
      if (!b.resp[1] || wr_t != 0) return;
      wr_t = $time;
      wr_resp = b.resp;
      wr_addr = b.addr;
    endfunction

    function void on_reset();
      clear();
    endfunction
  endclass
