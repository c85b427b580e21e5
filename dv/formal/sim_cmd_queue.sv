module sim_cmd_queue;

  localparam int DEPTH = 16;
  localparam int CYCLES = 20000;
  localparam int PROPS = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic push;
  logic [25:0] push_addr;
  logic pop;
  logic flush;
  logic [25:0] head_addr;
  logic [4:0] level;
  logic full;
  logic empty;

  mnt_cmd_queue #(
      .N(8)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .push_i     (push),
      .push_addr_i(push_addr),
      .pop_i      (pop),
      .flush_i    (flush),
      .head_addr_o(head_addr),
      .level_o    (level),
      .full_o     (full),
      .empty_o    (empty)
  );

  // reference queue, a full queue refuses a push even when the head leaves in the same cycle,
  // a flush wins over a push and a pop in the flush cycle still delivers
  logic [25:0] model[$];
  logic [25:0] popped;
  int model_level;
  always_ff @(posedge clk) begin
    automatic bit was_full = model.size() == DEPTH;
    if (!rst_n) begin
      model = {};
    end else begin
      if (pop && model.size() != 0) popped <= model.pop_front();
      if (flush) model = {};
      else if (push && !was_full) model.push_back(push_addr);
    end
    model_level <= model.size();
  end

  // random traffic with phases that fill and drain the queue
  int push_weight;
  int pop_weight;
  initial begin
    push = 1'b0;
    pop = 1'b0;
    flush = 1'b0;
    push_addr = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) begin
        push_weight = $urandom_range(10, 90);
        pop_weight = $urandom_range(10, 90);
      end
      push <= $urandom_range(99) < push_weight;
      push_addr <= $urandom;
      pop <= $urandom_range(99) < pop_weight;
      flush <= $urandom_range(999) < 3;
      @(posedge clk);
    end
    push <= 1'b0;
    pop <= 1'b0;
    flush <= 1'b0;
    repeat (2) @(posedge clk);
    report();
  end

  int fails[PROPS];
  int hits[PROPS];
  string names[PROPS] = '{"level_bound", "level_model", "full_flag", "empty_flag", "order", "push_refused"};

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  level_bound: assert property (level <= DEPTH) else fails[0]++;
  level_model: assert property (##1 level == model_level) else fails[1]++;
  full_flag: assert property (full == (level == DEPTH)) else fails[2]++;
  empty_flag: assert property (empty == (level == 0)) else fails[3]++;
  order: assert property (pop && !empty |=> head_addr == popped) else fails[4]++;
  push_refused: assert property (push && full && !pop && !flush |=> level == DEPTH) else fails[5]++;

  cover property (level != 0) hits[0]++;
  cover property (##1 push || pop) hits[1]++;
  cover property (full) hits[2]++;
  cover property (empty && $past(!empty)) hits[3]++;
  cover property (pop && !empty && flush) hits[4]++;
  cover property (push && full && !pop && !flush) hits[5]++;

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
    $display("formal-sim cmd_queue: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "formal-sim cmd_queue failed");
    $finish;
  endtask

endmodule
