// Fail FIFO of one wrapper, one entry per failing compare read.
module cmb_wrap_fifo
  import cmb_pkg::*;
#(
    parameter int unsigned INST_IDX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // compare output
    input logic                       i_push,
    input mem_addr_t                  i_addr,
    input logic      [DATA_W_MAX-1:0] i_bits,

    // collector side
    input  logic        i_pop,
    output fail_entry_t o_entry,
    output logic        o_hold_req
);

  // INSTANCE SHAPE
  localparam inst_cfg_t CFG = cmb_cfg_pkg::INST[INST_IDX];
  localparam int unsigned WIDTH = int'(CFG.width);
  localparam int unsigned BANK_W = $clog2(int'(CFG.banks));
  localparam int unsigned ROW_W = $clog2(int'(CFG.rows));
  localparam int unsigned COL_W = $clog2(int'(CFG.colmux));
  localparam int unsigned AW = BANK_W + ROW_W + COL_W;
  localparam int unsigned ENTRY_W = AW + WIDTH;

  // The hold reaches the root through the return tree, so every slot between
  // the root register and this FIFO can still push after it is raised. An
  // entry popped in the same cycle counts as free, which is safe because the
  // pop is registered at the collector and always takes an entry.
  localparam int unsigned FABRIC_LAT = fabric_levels(cmb_cfg_pkg::NUM_INST);
  localparam int unsigned HOLD_WINDOW = RETURN_LAT + 1 + FABRIC_LAT + WRAP_FLAG_LAT;
  localparam int unsigned HOLD_LEVEL = FAIL_FIFO_DEPTH - HOLD_WINDOW;
  localparam int unsigned CNT_W = $clog2(FAIL_FIFO_DEPTH + 1);

  // ENTRY PACKING
  // Only the instance's own address bits and data width are stored.
  function automatic logic [ENTRY_W-1:0] pack(input mem_addr_t addr,
                                              input logic [DATA_W_MAX-1:0] bits);
    logic [ENTRY_W-1:0] entry;
    entry = '0;
    for (int b = 0; b < int'(WIDTH); b++) entry[b] = bits[b];
    for (int b = 0; b < int'(COL_W); b++) entry[WIDTH+b] = addr.col[b];
    for (int b = 0; b < int'(ROW_W); b++) entry[WIDTH+COL_W+b] = addr.row[b];
    for (int b = 0; b < int'(BANK_W); b++) entry[WIDTH+COL_W+ROW_W+b] = addr.bank[b];
    return entry;
  endfunction

  function automatic fail_entry_t unpack(input logic [ENTRY_W-1:0] entry);
    fail_entry_t fields;
    fields = '0;
    for (int b = 0; b < int'(WIDTH); b++) fields.bits[b] = entry[b];
    for (int b = 0; b < int'(COL_W); b++) fields.addr.col[b] = entry[WIDTH+b];
    for (int b = 0; b < int'(ROW_W); b++) fields.addr.row[b] = entry[WIDTH+COL_W+b];
    for (int b = 0; b < int'(BANK_W); b++) fields.addr.bank[b] = entry[WIDTH+COL_W+ROW_W+b];
    return fields;
  endfunction

  // STORAGE
  logic [ENTRY_W-1:0] head;
  logic               empty;
  logic               full;
  logic [  CNT_W-1:0] count;

  cmb_fifo #(
      .DEPTH(FAIL_FIFO_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (pack(i_addr, i_bits)),
      .i_pop  (i_pop),
      .o_data (head),
      .o_empty(empty),
      .o_full (full),
      .o_count(count)
  );

  logic [CNT_W-1:0] level;

  assign level      = count - CNT_W'(i_pop);
  assign o_entry    = unpack(head);
  assign o_hold_req = (32'(level) >= HOLD_LEVEL);

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (FAIL_FIFO_DEPTH >= HOLD_WINDOW + 1)
    else
      $error(
          "cmb_wrap_fifo %0d: %0d entries do not cover the hold window of %0d",
          INST_IDX,
          FAIL_FIFO_DEPTH,
          HOLD_WINDOW
      );
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!full || i_pop))
  else $error("cmb_wrap_fifo %0d: fail pushed into a full FIFO", INST_IDX);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !empty)
  else $error("cmb_wrap_fifo %0d: pop of an empty FIFO", INST_IDX);

  a_entry_kept_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (unpack(
      pack(i_addr, i_bits)
  ) == fail_entry_t
'{addr: i_addr, bits: i_bits}
  ))
  else $error("cmb_wrap_fifo %0d: fail entry outside the instance shape", INST_IDX);

  a_entry_failing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (i_bits != '0))
  else $error("cmb_wrap_fifo %0d: entry without a failing bit", INST_IDX);
`endif

endmodule
