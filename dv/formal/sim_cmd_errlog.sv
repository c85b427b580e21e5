module sim_cmd_errlog;

  localparam int DEPTH = 16;
  localparam int CYCLES = 20000;
  localparam int PROPS = 6;
  localparam int ENTRY_W = 16 + 13 + 20 + 1 + 3 + 18 + 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic push;
  logic [ENTRY_W-1:0] push_entry;
  logic pop;
  logic [4:0] level;
  logic drop;
  logic [ENTRY_W-1:0] head_entry;

  mnt_cmd_errlog #(
      .N(8)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .push_i         (push),
      .push_layer_i   (push_entry[102:87]),
      .push_channel_i (push_entry[86:74]),
      .push_tile_i    (push_entry[73:54]),
      .push_retry_i   (push_entry[53]),
      .push_kind_i    (push_entry[52:50]),
      .push_pixel_i   (push_entry[49:32]),
      .push_syndrome_i(push_entry[31:0]),
      .pop_i          (pop),
      .level_o        (level),
      .drop_o         (drop),
      .head_layer_o   (head_entry[102:87]),
      .head_channel_o (head_entry[86:74]),
      .head_tile_o    (head_entry[73:54]),
      .head_retry_o   (head_entry[53]),
      .head_kind_o    (head_entry[52:50]),
      .head_pixel_o   (head_entry[49:32]),
      .head_syndrome_o(head_entry[31:0])
  );

  // reference log, a full log drops the new entry even when a pop frees a place
  logic [ENTRY_W-1:0] model[$];
  logic [ENTRY_W-1:0] model_head;
  int model_level;
  always_ff @(posedge clk) begin
    automatic bit was_full = model.size() == DEPTH;
    if (!rst_n) begin
      model = {};
    end else begin
      if (pop && model.size() != 0) void'(model.pop_front());
      if (push && !was_full) model.push_back(push_entry);
    end
    model_level <= model.size();
    model_head <= (model.size() != 0) ? model[0] : '0;
  end

  // random entries and pops with phases that fill and drain the log
  int push_weight;
  int pop_weight;
  initial begin
    push = 1'b0;
    pop = 1'b0;
    push_entry = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 400 == 0) begin
        push_weight = $urandom_range(5, 90);
        pop_weight = $urandom_range(5, 90);
      end
      push <= $urandom_range(99) < push_weight;
      push_entry <= {$urandom, $urandom, $urandom, $urandom};
      pop <= $urandom_range(99) < pop_weight;
      @(posedge clk);
    end
    push <= 1'b0;
    pop <= 1'b0;
    repeat (2) @(posedge clk);
    report();
  end

  int fails[PROPS];
  int hits[PROPS];
  string names[PROPS] = '{"level_bound", "level_model", "drop_flag", "empty_head", "order",
                          "first_entry"};

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  level_bound: assert property (level <= DEPTH) else fails[0]++;
  level_model: assert property (##1 level == model_level) else fails[1]++;
  drop_flag: assert property (drop == (push && level == DEPTH)) else fails[2]++;
  empty_head: assert property (level == 0 |-> head_entry == '0) else fails[3]++;
  order: assert property (##1 head_entry == model_head) else fails[4]++;
  first_entry: assert property (push && level == 0 |=> head_entry == $past(push_entry)) else fails[5]++;

  cover property (level == DEPTH) hits[0]++;
  cover property (##1 push || pop) hits[1]++;
  cover property (push && pop && level == DEPTH) hits[2]++;
  cover property (level == 0) hits[3]++;
  cover property (pop && level > 1) hits[4]++;
  cover property (push && level == 0) hits[5]++;

  task automatic report();
    int passed = 0;
    int failed = 0;
    for (int prop = 0; prop < PROPS; prop++) begin
      if (fails[prop] == 0 && hits[prop] != 0) begin
        passed++;
      end else begin
        failed++;
        $display("%s: %0d failures, %0d cycles exercised", names[prop], fails[prop], hits[prop]);
      end
    end
    $display("formal-sim cmd_errlog: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "formal-sim cmd_errlog failed");
    $finish;
  endtask

endmodule
