// Synchronous FIFO with first-word fall-through output and occupancy count.
module cmb_fifo #(
    parameter  int unsigned DEPTH = 4,
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned PTR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty,
    output logic             o_full,
    output logic [CNT_W-1:0] o_count
);

  // STORAGE
  logic [WIDTH-1:0] entry_r  [DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic             push_ok;
  logic             pop_ok;

  assign push_ok = i_push && (!o_full || i_pop);
  assign pop_ok  = i_pop && !o_empty;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  always_ff @(posedge i_clk) begin
    if (push_ok) begin
      entry_r[wr_ptr_r] <= i_data;
    end
  end

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push_ok) wr_ptr_r <= ptr_inc(wr_ptr_r);
      if (pop_ok) rd_ptr_r <= ptr_inc(rd_ptr_r);
      count_r <= count_r + CNT_W'(push_ok) - CNT_W'(pop_ok);
    end
  end

  assign o_data  = entry_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (32'(count_r) == DEPTH);
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) o_full && !i_pop |-> !i_push;
  endproperty
  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) o_empty |-> !i_pop;
  endproperty
  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH;
  endproperty
  assert_no_overflow :
  assert property (p_no_overflow);
  assert_no_underflow :
  assert property (p_no_underflow);
  assert_count_range :
  assert property (p_count_range);
`endif

endmodule
