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
    input  logic        i_pop_send,  // with i_pop, the head entry becomes a record
    output fail_entry_t o_rec,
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

  // DEPTH AND HOLD LEVEL
  // The hold register is set from the count that includes this cycle's push
  // and pop, so at most W - 1 more pushes arrive once it is set. Holding from
  // HOLD_LEVEL = DEPTH - W + 1 entries on fills the FIFO exactly. A wrapper
  // that fails on every read is popped P cycles after each push and keeps P
  // entries, one below the level, so it is never held. A hold from the
  // registered count would need one entry more.
  localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned DEPTH = fail_fifo_depth(NUM_INST);
  localparam int unsigned WINDOW = hold_window(NUM_INST);
  localparam int unsigned POP_LAT = push_pop_lat(NUM_INST);
  localparam int unsigned HOLD_LEVEL = DEPTH - WINDOW + 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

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
  logic [  CNT_W-1:0] count_nxt;

  cmb_fifo #(
      .DEPTH(DEPTH),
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

  assign count_nxt = count + CNT_W'(i_push) - CNT_W'(i_pop);

  // RECORD AND HOLD REGISTERS
  fail_entry_t rec_r;
  logic        hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_r  <= '0;
      hold_r <= 1'b0;
    end else begin
      rec_r  <= (i_pop && i_pop_send) ? unpack(head) : '0;
      hold_r <= (32'(count_nxt) >= HOLD_LEVEL);
    end
  end

  assign o_rec      = rec_r;
  assign o_hold_req = hold_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (HOLD_LEVEL > POP_LAT && HOLD_LEVEL <= DEPTH)
    else
      $error(
          "cmb_wrap_fifo %0d: hold level %0d outside %0d to %0d",
          INST_IDX,
          HOLD_LEVEL,
          POP_LAT + 1,
          DEPTH
      );
    assert (DEPTH * ENTRY_W <= 4096)
    else $error("cmb_wrap_fifo %0d: %0d storage bits", INST_IDX, DEPTH * ENTRY_W);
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

  a_send_with_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_send |-> i_pop)
  else $error("cmb_wrap_fifo %0d: send without a pop", INST_IDX);

  a_record_only_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && i_pop_send) |=> (o_rec == '0))
  else $error("cmb_wrap_fifo %0d: record driven without a send", INST_IDX);

  a_hold_from_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold_req == (32'(count) >= HOLD_LEVEL))
  else $error("cmb_wrap_fifo %0d: hold request off the entry count", INST_IDX);

  a_entry_failing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (i_bits != '0))
  else $error("cmb_wrap_fifo %0d: entry without a failing bit", INST_IDX);
`endif

endmodule
