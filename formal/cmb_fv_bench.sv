// Random Verilator bench that drives the free inputs of one proof wrapper.
`ifndef FV_EVENT_W
`define FV_EVENT_W 4
`endif

module cmb_fv_bench;

  localparam int unsigned STIM_W = 64;
  localparam int unsigned EVENT_W = `FV_EVENT_W;
  localparam int unsigned MIN_EVENTS = 8;  // each activity flag, or the run is vacuous

  logic                      clk = 1'b0;
  logic        [ STIM_W-1:0] stim = '0;
  logic        [EVENT_W-1:0] events;
  int unsigned               seen                                              [EVENT_W];
  int unsigned               cycles = 200000;
  int unsigned               reset_cycles = 4;
  int unsigned               period = 0;  // 0 is one reset window at the start
  string                     name = "wrapper";
  int unsigned               cycle = 0;

  always #5 clk = ~clk;

  `FV_TOP #(
      .STIM_W(STIM_W)
  ) u_fv (
      .i_clk   (clk),
      .i_stim  (stim),
      .o_events(events)
  );

  // STIMULUS
  // All bits 0 for the reset window, then fresh random bits after every edge.
  // A wrapper reads all bits 0 as its reset.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (((period == 0) ? cycle : (cycle % period)) < reset_cycles) begin
      stim <= '0;
    end else begin
      stim <= {$urandom(), $urandom()};
    end
  end

  always @(posedge clk) begin
    for (int i = 0; i < EVENT_W; i++) begin
      if (events[i]) seen[i] = seen[i] + 1;
    end
  end

  // RESULT
  initial begin
    int unsigned missing;
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("name=%s", name));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("period=%d", period));
    for (int i = 0; i < EVENT_W; i++) seen[i] = 0;

    // Watchdog: the run ends after the cycle limit whatever the wrapper does
    repeat (cycles) @(posedge clk);
    missing = 0;
    for (int i = 0; i < EVENT_W; i++) begin
      $display("event %0d seen %0d times", i, seen[i]);
      if (seen[i] < MIN_EVENTS) missing++;
    end
    if (missing != 0) begin
      $display("WATCHDOG %0d activity flags below %0d after %0d cycles", missing, MIN_EVENTS,
               cycles);
      $display("FAIL %s", name);
      $display("0 passed, 1 failed");
    end else begin
      $display("PASS %s", name);
      $display("1 passed, 0 failed");
    end
    $finish;
  end

endmodule
