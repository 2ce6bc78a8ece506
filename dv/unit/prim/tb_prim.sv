// Unit testbench of the primitive wrappers against queue and array models.
module tb_prim;

  localparam int unsigned FIFO_DEPTH = 5;
  localparam int unsigned FIFO_WIDTH = 12;
  localparam int unsigned RF_DEPTH = 12;
  localparam int unsigned RF_WIDTH = 20;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned TREE_N = 20;  // three nodes below the root at a fan-in of eight
  localparam int unsigned TREE_WIDTH = 6;
  localparam int unsigned TREE_LEVELS = 2;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned errors = 0;
  int unsigned seed = 11;

  always #5 clk = ~clk;

  function automatic int unsigned rng();
    seed = seed * 1103515245 + 12345;
    return seed >> 8;
  endfunction

  // FIFO
  logic                  fifo_push;
  logic                  fifo_pop;
  logic [FIFO_WIDTH-1:0] fifo_din;
  logic [FIFO_WIDTH-1:0] fifo_dout;
  logic                  fifo_empty;
  logic                  fifo_full;
  logic [           2:0] fifo_count;

  cmb_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_WIDTH)
  ) u_fifo (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (fifo_push),
      .i_data (fifo_din),
      .i_pop  (fifo_pop),
      .o_data (fifo_dout),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  // REGISTER FILE
  logic                        rf_we;
  logic [$clog2(RF_DEPTH)-1:0] rf_waddr;
  logic [        RF_WIDTH-1:0] rf_wdata;
  logic                        rf_re;
  logic [$clog2(RF_DEPTH)-1:0] rf_raddr;
  logic [        RF_WIDTH-1:0] rf_rdata;

  cmb_rf_1r1w #(
      .DEPTH(RF_DEPTH),
      .WIDTH(RF_WIDTH)
  ) u_rf (
      .i_clk  (clk),
      .i_we   (rf_we),
      .i_waddr(rf_waddr),
      .i_wdata(rf_wdata),
      .i_re   (rf_re),
      .i_raddr(rf_raddr),
      .o_rdata(rf_rdata)
  );

  // SYNCHRONIZERS
  logic sync_in;
  logic sync_out;
  logic rst_in_n;
  logic rst_out_n;

  cmb_sync #(
      .WIDTH(1)
  ) u_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_async(sync_in),
      .o_sync (sync_out)
  );

  cmb_rst_sync u_rst_sync (
      .i_clk  (clk),
      .i_rst_n(rst_in_n),
      .o_rst_n(rst_out_n)
  );

  // REGISTERED TREES
  logic [    TREE_N-1:0][TREE_WIDTH-1:0] or_in;
  logic [TREE_WIDTH-1:0]                 or_out;
  logic [TREE_WIDTH-1:0]                 broadcast_in;
  logic [    TREE_N-1:0][TREE_WIDTH-1:0] broadcast_out;
  logic [    TREE_N-1:0][TREE_WIDTH-1:0] vector_in;
  logic [    TREE_N-1:0][TREE_WIDTH-1:0] vector_out;

  cmb_or_tree #(
      .WIDTH (TREE_WIDTH),
      .N     (TREE_N),
      .LEVELS(TREE_LEVELS)
  ) u_or_tree (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_data (or_in),
      .o_data (or_out)
  );

  cmb_fanout_tree #(
      .WIDTH    (TREE_WIDTH),
      .N        (TREE_N),
      .BROADCAST(1'b1),
      .LEVELS   (TREE_LEVELS)
  ) u_broadcast_tree (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_data (broadcast_in),
      .o_data (broadcast_out)
  );

  cmb_fanout_tree #(
      .WIDTH    (TREE_WIDTH),
      .N        (TREE_N),
      .BROADCAST(1'b0),
      .LEVELS   (TREE_LEVELS)
  ) u_vector_tree (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_data (vector_in),
      .o_data (vector_out)
  );

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 10) $display("  %s", what);
    end
  endtask

  task automatic end_case(input string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
    errors = 0;
  endtask

  initial begin
    logic [FIFO_WIDTH-1:0] queue[$];
    logic [RF_WIDTH-1:0] array[RF_DEPTH];
    logic [RF_WIDTH-1:0] expect_rdata;
    bit expect_valid;
    int unsigned push_bias;
    logic [TREE_WIDTH-1:0] or_queue[$];
    logic [TREE_WIDTH-1:0] broadcast_queue[$];
    logic [TREE_N-1:0][TREE_WIDTH-1:0] vector_queue[$];
    logic [TREE_WIDTH-1:0] or_all;

    rst_n = 1'b0;
    fifo_push = 1'b0;
    fifo_pop = 1'b0;
    fifo_din = '0;
    rf_we = 1'b0;
    rf_re = 1'b0;
    rf_waddr = '0;
    rf_raddr = '0;
    rf_wdata = '0;
    sync_in = 1'b0;
    rst_in_n = 1'b0;
    or_in = '0;
    broadcast_in = '0;
    vector_in = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // FIFO against a queue, with phases that keep it full and empty
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      push_bias = ((cycle / 500) % 3 == 0) ? 80 : (((cycle / 500) % 3 == 1) ? 20 : 50);
      fifo_push = (rng() % 100) < push_bias && (!fifo_full || (rng() % 2 == 0));
      fifo_pop  = !fifo_empty && (rng() % 100) < (100 - push_bias);
      if (fifo_full && !fifo_pop) fifo_push = 1'b0;
      fifo_din = FIFO_WIDTH'(rng());
      check(32'(fifo_count) == queue.size(), $sformatf(
            "count %0d, model %0d", fifo_count, queue.size()));
      check(fifo_empty == (queue.size() == 0), "empty flag");
      check(fifo_full == (queue.size() == FIFO_DEPTH), "full flag");
      if (queue.size() != 0) check(fifo_dout == queue[0], "head data");
      @(posedge clk);
      if (fifo_pop) void'(queue.pop_front());
      if (fifo_push) queue.push_back(fifo_din);
      #1;
    end
    fifo_push = 1'b0;
    fifo_pop  = 1'b0;
    end_case("fifo_random_against_queue");

    // FIFO cleared by reset while holding entries
    while (!fifo_full) begin
      fifo_push = 1'b1;
      @(posedge clk);
      #1;
    end
    fifo_push = 1'b0;
    rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    check(fifo_empty && fifo_count == 0 && !fifo_full, "not empty after reset");
    end_case("fifo_reset_with_entries");

    // Register file against an array, read before write on one address
    foreach (array[i]) begin
      rf_we = 1'b1;
      rf_waddr = 4'(i);
      rf_wdata = RF_WIDTH'(rng());
      array[i] = rf_wdata;
      @(posedge clk);
      #1;
    end
    rf_we = 1'b0;
    expect_valid = 0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      rf_we = rng() % 2 == 0;
      rf_waddr = 4'(rng() % RF_DEPTH);
      rf_wdata = RF_WIDTH'(rng());
      rf_re = rng() % 3 != 0;
      rf_raddr = (rng() % 4 == 0) ? rf_waddr : 4'(rng() % RF_DEPTH);
      if (expect_valid) check(rf_rdata == expect_rdata, "read data");
      expect_valid = rf_re;
      expect_rdata = rf_re ? array[rf_raddr] : expect_rdata;
      @(posedge clk);
      if (rf_we) array[rf_waddr] = rf_wdata;
      #1;
    end
    rf_we = 1'b0;
    rf_re = 1'b0;
    end_case("rf_random_against_array");

    // Trees against delay lines. Most OR inputs are 0, as in the count and
    // record returns, so that a lost word shows in the OR.
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      or_all = '0;
      for (int unsigned i = 0; i < TREE_N; i++) begin
        or_in[i] = (rng() % 16 == 0) ? TREE_WIDTH'(rng()) : '0;
        or_all = or_all | or_in[i];
        vector_in[i] = TREE_WIDTH'(rng());
      end
      broadcast_in = TREE_WIDTH'(rng());
      if (or_queue.size() == TREE_LEVELS) begin
        check(or_out == or_queue.pop_front(), "OR tree output");
        check(broadcast_out == {TREE_N{broadcast_queue.pop_front()}}, "broadcast leaves");
        check(vector_out == vector_queue.pop_front(), "vector leaves");
      end
      or_queue.push_back(or_all);
      broadcast_queue.push_back(broadcast_in);
      vector_queue.push_back(vector_in);
      @(posedge clk);
      #1;
    end
    end_case("trees_random_against_delay_lines");

    // Trees cleared by reset
    rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    check(or_out == '0 && broadcast_out == '0 && vector_out == '0, "tree output after reset");
    end_case("trees_reset");

    // Synchronizer latency and reset synchronizer release
    sync_in = 1'b1;
    @(posedge clk);
    #1 check(sync_out == 1'b0, "synchronizer passed a level after one edge");
    @(posedge clk);
    #1 check(sync_out == 1'b1, "synchronizer took more than two edges");
    rst_in_n = 1'b0;
    @(posedge clk);
    #1 check(!rst_out_n, "reset not asserted");
    rst_in_n = 1'b1;
    #1 check(!rst_out_n, "release passed at once");
    @(posedge clk);
    #1 check(!rst_out_n, "release after one edge");
    @(posedge clk);
    #1 check(rst_out_n, "release took more than two edges");
    rst_in_n = 1'b0;
    #1 check(!rst_out_n, "reset assertion was delayed");
    end_case("synchronizer_latency");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
