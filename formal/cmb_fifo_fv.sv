// Proof wrapper of the FIFO primitive: order, count and flags against one watched entry.
module cmb_fifo_fv #(
    parameter int unsigned STIM_W = 64,
    parameter int unsigned DEPTH  = 5
) (
    input  logic              i_clk,
    input  logic [STIM_W-1:0] i_stim,
    output logic [       3:0] o_events
);

  localparam int unsigned WIDTH = 4;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // FREE INPUTS
  // Bits are combined only to bias the random bench toward rare resets and full
  // phases. Every input sequence stays reachable for the proof.
  logic             rst_n;
  logic             push_want;
  logic             pop_want;
  logic             watch_pick;
  logic [WIDTH-1:0] data_in;

  assign rst_n      = |i_stim[5:0];
  assign push_want  = i_stim[6] | i_stim[7];
  assign pop_want   = i_stim[8] & (i_stim[9] | i_stim[10]);
  assign watch_pick = i_stim[11] & i_stim[12];
  assign data_in    = i_stim[16:13];

  // DUT
  // The user contract of the primitive holds by construction, so push only with
  // room or a pop and pop only while not empty.
  logic             push;
  logic             pop;
  logic [WIDTH-1:0] data_out;
  logic             empty;
  logic             full;
  logic [CNT_W-1:0] count;

  assign pop  = pop_want && !empty;
  assign push = push_want && (!full || pop);

  cmb_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (data_in),
      .i_pop  (pop),
      .o_data (data_out),
      .o_empty(empty),
      .o_full (full),
      .o_count(count)
  );

  // REFERENCE COUNT
  logic [CNT_W-1:0] model_count_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      model_count_r <= '0;
    end else begin
      model_count_r <= model_count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // WATCHED ENTRY
  // One push, picked freely, is followed through the queue. Its place counts
  // the entries ahead of it, so it must leave with the pop that finds place 0.
  logic             watch_live_r;
  logic             watch_done_r;
  logic [CNT_W-1:0] watch_place_r;
  logic [WIDTH-1:0] watch_data_r;
  logic             watch_push;
  logic             watch_pop;

  assign watch_push = push && watch_pick && !watch_live_r && !watch_done_r;
  assign watch_pop  = pop && watch_live_r && (watch_place_r == '0);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_live_r  <= 1'b0;
      watch_done_r  <= 1'b0;
      watch_place_r <= '0;
      watch_data_r  <= '0;
    end else if (watch_push) begin
      watch_live_r  <= 1'b1;
      watch_place_r <= count - CNT_W'(pop);
      watch_data_r  <= data_in;
    end else if (watch_pop) begin
      watch_live_r <= 1'b0;
      watch_done_r <= 1'b1;
    end else if (pop && watch_live_r) begin
      watch_place_r <= watch_place_r - 1'b1;
    end
  end

  // Activity seen by the bench
  assign o_events = {watch_pop, full && rst_n, push && pop && rst_n, watch_push};

  // PROPERTIES, PROOF FORM
  // Immediate assertions and single-expression properties for SymbiYosys.
  a_count_model_f :
  assert property (@(posedge i_clk) !rst_n || (count == model_count_r));

  a_count_range_f :
  assert property (@(posedge i_clk) !rst_n || (32'(count) <= DEPTH));

  a_flags_f :
  assert property (@(posedge i_clk)
    !rst_n || ((empty == (count == '0)) && (full == (32'(count) == DEPTH))));

  a_watch_order_f :
  assert property (@(posedge i_clk) !rst_n || !watch_pop || (data_out == watch_data_r));

  a_watch_inside_f :
  assert property (@(posedge i_clk) !rst_n || !watch_live_r || (watch_place_r < count));

`ifdef FORMAL
  // Reset in the first step, as the bench does
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!rst_n);
  end
`else
  // PROPERTIES, SIMULATION FORM
  a_count_model :
  assert property (@(posedge i_clk) disable iff (!rst_n) count == model_count_r);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  a_flags :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (empty == (count == '0)) && (full == (32'(count) == DEPTH)));

  a_watch_order :
  assert property (@(posedge i_clk) disable iff (!rst_n) watch_pop |-> data_out == watch_data_r);

  a_watch_inside :
  assert property (@(posedge i_clk) disable iff (!rst_n) watch_live_r |-> watch_place_r < count);
`endif

endmodule
