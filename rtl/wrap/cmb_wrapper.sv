// Test wrapper of one SRAM instance: slot decode, stimulus, mux and compare.
module cmb_wrapper
  import cmb_pkg::*;
#(
    parameter int unsigned INST_IDX = 0,
    parameter bit HAS_DIAG = cmb_cfg_pkg::HAS_DIAG,
    parameter bit HAS_TRANSPARENT = cmb_cfg_pkg::HAS_TRANSPARENT,
    localparam int unsigned NUM_BYTES = DATA_W_MAX / 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_por_n,

    // slot broadcast
    input slot_t                 i_slot,
    input logic                  i_member,
    input logic                  i_test_mode,
    input logic  [NUM_BYTES-1:0] i_byte_mask,
    input logic                  i_transparent,

    // results
    output logic                       o_fail_flag,
    output logic                       o_hold_req,
    output logic                       o_cmp_valid,
    output logic      [DATA_W_MAX-1:0] o_cmp_bits,
    output mem_addr_t                  o_cmp_addr,
    output tag_t                       o_cmp_tag,
    output bg_t                        o_cmp_bg,

    // fail FIFO, popped by the collector
    input  logic        i_pop,
    input  logic        i_pop_send,
    output fail_entry_t o_rec,

    // word reads, FAIL_COUNT clear, TSTATE clear
    input  cnt_req_t                   i_cnt_req,
    output logic     [WRAP_WORD_W-1:0] o_cnt,

    // applied repair, loaded from the repair segment
    input logic         i_repair_update,
    input repair_word_t i_repair_word,

    // memory port
    output logic                  o_mem_ce,
    output logic                  o_mem_we,
    output logic [ADDR_W_MAX-1:0] o_mem_addr,
    output logic [DATA_W_MAX-1:0] o_mem_wdata,
    output logic [DATA_W_MAX-1:0] o_mem_wmask,
    output logic                  o_mem_ecc_bypass,
    input  logic [DATA_W_MAX-1:0] i_mem_rdata,

    // functional port
    input  logic                  i_fn_ce,
    input  logic                  i_fn_we,
    input  logic [ADDR_W_MAX-1:0] i_fn_addr,
    input  logic [DATA_W_MAX-1:0] i_fn_wdata,
    input  logic [DATA_W_MAX-1:0] i_fn_wmask,
    output logic [DATA_W_MAX-1:0] o_fn_rdata,

    output logic         o_test_mode,
    output repair_word_t o_repair
);

  // INSTANCE SHAPE
  localparam inst_cfg_t CFG = cmb_cfg_pkg::INST[INST_IDX];
  localparam int unsigned BANKS = int'(CFG.banks);
  localparam int unsigned ROWS = int'(CFG.rows);
  localparam int unsigned COLMUX = int'(CFG.colmux);
  localparam int unsigned WIDTH = int'(CFG.width);
  localparam int unsigned READ_LAT = int'(CFG.read_lat);
  localparam bit ECC = CFG.ecc;
  localparam bit BYTE_WRITE = CFG.byte_write;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned COL_W = $clog2(COLMUX);
  localparam int unsigned AW = BANK_W + ROW_W + COL_W;
  localparam int unsigned LANES = (WIDTH + TSIG_W - 1) / TSIG_W;

  // Every wrapper pads its receive stage up to the largest read latency, so
  // all results leave WRAP_FLAG_LAT cycles after the slot arrives.
  localparam int unsigned RCV_STAGES = 1 + MAX_READ_LAT - READ_LAT;

  function automatic logic [ADDR_W_MAX-1:0] addr_mask();
    logic [ADDR_W_MAX-1:0] mask;
    mask = '0;
    for (int b = 0; b < int'(AW); b++) mask[b] = 1'b1;
    return mask;
  endfunction

  localparam logic [DATA_W_MAX-1:0] WIDTH_MASK = data_width_mask(WIDTH);
  localparam logic [ADDR_W_MAX-1:0] ADDR_MASK = addr_mask();

  function automatic logic [DATA_W_MAX-1:0] byte_bits(input logic [NUM_BYTES-1:0] mask);
    logic [DATA_W_MAX-1:0] bits;
    for (int unsigned b = 0; b < DATA_W_MAX; b++) bits[b] = mask[b>>3];
    return bits;
  endfunction

  function automatic logic [ADDR_W_MAX-1:0] pack(input mem_addr_t fields);
    logic [ADDR_W_MAX-1:0] packed_addr;
    packed_addr = '0;
    for (int b = 0; b < int'(COL_W); b++) packed_addr[b] = fields.col[b];
    for (int b = 0; b < int'(ROW_W); b++) packed_addr[COL_W+b] = fields.row[b];
    for (int b = 0; b < int'(BANK_W); b++) packed_addr[COL_W+ROW_W+b] = fields.bank[b];
    return packed_addr;
  endfunction

  // MODE AND MASK REGISTERS
  logic test_mode_r;
  logic ecc_bypass_r;
  logic [NUM_BYTES-1:0] byte_mask_r;
  logic [DATA_W_MAX-1:0] byte_enable;

  // A transparent run reads and writes through the ECC, so that every word
  // keeps valid check bits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_mode_r  <= 1'b0;
      ecc_bypass_r <= 1'b0;
      byte_mask_r  <= '1;
    end else begin
      test_mode_r  <= i_test_mode;
      ecc_bypass_r <= ECC && i_test_mode && !(HAS_TRANSPARENT && i_transparent);
      byte_mask_r  <= i_byte_mask;
    end
  end

  assign byte_enable = byte_bits(byte_mask_r);

  // RECEIVE
  slot_t rcv_slot_r  [RCV_STAGES];
  logic  rcv_member_r[RCV_STAGES];
  slot_t rcv_slot;
  logic  rcv_member;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned i = 0; i < RCV_STAGES; i++) begin
        rcv_slot_r[i]   <= SLOT_IDLE;
        rcv_member_r[i] <= 1'b0;
      end
    end else begin
      rcv_slot_r[0]   <= i_slot;
      rcv_member_r[0] <= i_member;
      for (int unsigned i = 1; i < RCV_STAGES; i++) begin
        rcv_slot_r[i]   <= rcv_slot_r[i-1];
        rcv_member_r[i] <= rcv_member_r[i-1];
      end
    end
  end

  assign rcv_slot   = rcv_slot_r[RCV_STAGES-1];
  assign rcv_member = rcv_member_r[RCV_STAGES-1];

  // DECODE
  mem_addr_t dec_addr_nxt;
  logic      dec_live;
  op_kind_e  dec_kind_r;
  logic      dec_clear_r;
  tmode_e    dec_tmode_r;
  logic      dec_check_r;
  mem_addr_t dec_addr_r;
  bg_t       dec_bg_r;
  logic      dec_pol_r;
  tag_t      dec_tag_r;

  cmb_wrap_addr #(
      .INST_IDX(INST_IDX)
  ) u_addr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (rcv_member),
      .i_first  (rcv_slot.first),
      .i_advance(rcv_slot.advance),
      .i_dir    (rcv_slot.dir),
      .i_order  (rcv_slot.order),
      .i_mode   (rcv_slot.mode),
      .i_pow_bit(rcv_slot.pow_bit),
      .o_addr   (dec_addr_nxt),
      .o_live   (dec_live)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_kind_r  <= OP_IDLE;
      dec_clear_r <= 1'b0;
      dec_tmode_r <= TM_OFF;
      dec_check_r <= 1'b0;
    end else begin
      dec_kind_r  <= (rcv_member && dec_live) ? rcv_slot.kind : OP_IDLE;
      dec_clear_r <= rcv_slot.clear;
      dec_tmode_r <= HAS_TRANSPARENT ? rcv_slot.tmode : TM_OFF;
      dec_check_r <= HAS_TRANSPARENT && rcv_member && (rcv_slot.tmode == TM_CHECK);
    end
  end

  always_ff @(posedge i_clk) begin
    dec_addr_r <= dec_addr_nxt;
    dec_bg_r   <= rcv_slot.bg;
    dec_pol_r  <= rcv_slot.pol;
    dec_tag_r  <= rcv_slot.tag;
  end

  // STIMULUS
  logic      [DATA_W_MAX-1:0] bg_data;
  logic                       stim_ce_r;
  logic                       stim_we_r;
  logic                       stim_cmp_r;
  logic                       stim_clear_r;
  logic                       stim_trans_read_r;
  logic                       stim_trans_cmp_r;
  logic                       stim_trans_write_r;
  tmode_e                     stim_tmode_r;
  logic                       stim_check_r;
  logic      [ADDR_W_MAX-1:0] stim_addr_r;
  logic      [DATA_W_MAX-1:0] stim_wdata_r;
  logic      [DATA_W_MAX-1:0] stim_wmask_r;
  mem_addr_t                  stim_fields_r;
  bg_t                        stim_bg_r;
  logic                       stim_pol_r;
  tag_t                       stim_tag_r;

  cmb_wrap_bg #(
      .INST_IDX(INST_IDX)
  ) u_wdata (
      .i_bg  (dec_bg_r),
      .i_pol (dec_pol_r),
      .i_addr(dec_addr_r),
      .o_data(bg_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stim_ce_r    <= 1'b0;
      stim_we_r    <= 1'b0;
      stim_cmp_r   <= 1'b0;
      stim_clear_r <= 1'b0;
    end else begin
      stim_ce_r    <= (dec_kind_r != OP_IDLE);
      stim_we_r    <= (dec_kind_r == OP_WRITE);
      stim_cmp_r   <= (dec_kind_r == OP_READ) && (dec_tmode_r == TM_OFF);
      stim_clear_r <= dec_clear_r;
    end
  end

  // Reads of a transparent run go to the content register and signatures only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stim_trans_read_r  <= 1'b0;
      stim_trans_cmp_r   <= 1'b0;
      stim_trans_write_r <= 1'b0;
      stim_tmode_r       <= TM_OFF;
      stim_check_r       <= 1'b0;
    end else begin
      stim_trans_read_r <= (dec_tmode_r == TM_PREDICT || dec_tmode_r == TM_TEST)
          && (dec_kind_r == OP_READ || dec_kind_r == OP_READ_NCMP);
      stim_trans_cmp_r <= (dec_tmode_r == TM_PREDICT || dec_tmode_r == TM_TEST)
          && (dec_kind_r == OP_READ);
      stim_trans_write_r <= (dec_tmode_r == TM_TEST) && (dec_kind_r == OP_WRITE);
      stim_tmode_r <= dec_tmode_r;
      stim_check_r <= dec_check_r;
    end
  end

  // Write data loads on writes only, to keep the wide stimulus quiet on reads
  always_ff @(posedge i_clk) begin
    stim_addr_r   <= pack(dec_addr_r);
    stim_fields_r <= dec_addr_r;
    stim_bg_r     <= dec_bg_r;
    stim_pol_r    <= dec_pol_r;
    stim_tag_r    <= dec_tag_r;
    if (dec_kind_r == OP_WRITE) begin
      stim_wdata_r <= bg_data;
      stim_wmask_r <= BYTE_WRITE ? (byte_enable & WIDTH_MASK) : WIDTH_MASK;
    end
  end

  // TRANSPARENT RUNS
  logic [DATA_W_MAX-1:0] keep_data;
  logic [DATA_W_MAX-1:0] test_wdata;
  logic check_fail;
  logic [LANES-1:0][TSIG_W-1:0] sig_pred;
  logic [LANES-1:0][TSIG_W-1:0] sig_test;
  logic content_lost;
  logic word_addressed;

  assign word_addressed = i_cnt_req.valid && (32'(i_cnt_req.inst) == INST_IDX);

  if (HAS_TRANSPARENT) begin : g_trans
    cmb_wrap_trans #(
        .INST_IDX(INST_IDX)
    ) u_trans (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_por_n      (i_por_n),
        .i_test_arrive(i_member && (i_slot.tmode == TM_TEST)),
        .i_read       (stim_trans_read_r),
        .i_cmp        (stim_trans_cmp_r),
        .i_write      (stim_trans_write_r),
        .i_tmode      (stim_tmode_r),
        .i_check      (stim_check_r),
        .i_clear      (stim_clear_r),
        .i_pol        (stim_pol_r),
        .i_addr       (stim_fields_r),
        .i_bg         (stim_bg_r),
        .i_rdata      (i_mem_rdata),
        .i_cmp_mask   (byte_enable & WIDTH_MASK),
        .o_write_data (keep_data),
        .o_check_fail (check_fail),
        .i_lost_clear (word_addressed && i_cnt_req.lost_clear && (i_cnt_req.word == WORD_TSTATE)),
        .o_sig_pred   (sig_pred),
        .o_sig_test   (sig_test),
        .o_lost       (content_lost)
    );
  end else begin : g_no_trans
    logic unused_trans;

    assign unused_trans = ^{i_transparent, i_cnt_req.lost_clear, stim_trans_read_r,
                            stim_trans_cmp_r, stim_tmode_r, stim_check_r};
    assign keep_data = '0;
    assign check_fail = 1'b0;
    assign sig_pred = '0;
    assign sig_test = '0;
    assign content_lost = 1'b0;
  end

  // The content of a test pass write is selected behind the stimulus
  // register, because the background path into it has little slack left.
  assign test_wdata = stim_trans_write_r ? keep_data : stim_wdata_r;

  // TEST AND FUNCTIONAL MUX
  assign o_mem_ce = test_mode_r ? stim_ce_r : i_fn_ce;
  assign o_mem_we = test_mode_r ? stim_we_r : i_fn_we;
  assign o_mem_addr = test_mode_r ? stim_addr_r : (i_fn_addr & ADDR_MASK);
  assign o_mem_wdata = test_mode_r ? test_wdata : (i_fn_wdata & WIDTH_MASK);
  assign o_mem_wmask = test_mode_r ? stim_wmask_r : (i_fn_wmask & WIDTH_MASK);
  assign o_mem_ecc_bypass = ecc_bypass_r;
  assign o_fn_rdata = i_mem_rdata;
  assign o_test_mode = test_mode_r;

  // COMPARE
  logic [FAIL_CNT_W-1:0] fail_count;

  cmb_wrap_cmp #(
      .INST_IDX(INST_IDX)
  ) u_cmp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmp        (stim_cmp_r),
      .i_clear      (stim_clear_r),
      .i_addr       (stim_fields_r),
      .i_bg         (stim_bg_r),
      .i_pol        (stim_pol_r),
      .i_tag        (stim_tag_r),
      .i_rdata      (i_mem_rdata),
      .i_cmp_mask   (byte_enable & WIDTH_MASK),
      .i_count_clear(i_cnt_req.clear),
      .i_check_fail (check_fail),
      .o_fail_flag  (o_fail_flag),
      .o_cmp_valid  (o_cmp_valid),
      .o_cmp_bits   (o_cmp_bits),
      .o_cmp_addr   (o_cmp_addr),
      .o_cmp_tag    (o_cmp_tag),
      .o_cmp_bg     (o_cmp_bg),
      .o_fail_count (fail_count)
  );

  // WORD READ
  // Only the addressed wrapper answers, so the OR tree above needs no select.
  logic [WRAP_WORD_W-1:0] word_nxt;
  logic [WRAP_WORD_W-1:0] cnt_r;

  always_comb begin
    word_nxt = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      if (i_cnt_req.word == WORD_SIG_PRED + WRAP_WORD_IDX_W'(k)) word_nxt = sig_pred[k];
      if (i_cnt_req.word == WORD_SIG_TEST + WRAP_WORD_IDX_W'(k)) word_nxt = sig_test[k];
    end
    if (i_cnt_req.word == WORD_FAIL_COUNT) word_nxt = WRAP_WORD_W'(fail_count);
    if (i_cnt_req.word == WORD_TSTATE) word_nxt = WRAP_WORD_W'(content_lost);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= word_addressed ? word_nxt : '0;
    end
  end

  assign o_cnt = cnt_r;

  // FAIL FIFO
  if (HAS_DIAG) begin : g_fifo
    cmb_wrap_fifo #(
        .INST_IDX(INST_IDX)
    ) u_fifo (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_push    (o_fail_flag && o_cmp_valid),
        .i_addr    (o_cmp_addr),
        .i_bits    (o_cmp_bits),
        .i_pop     (i_pop),
        .i_pop_send(i_pop_send),
        .o_rec     (o_rec),
        .o_hold_req(o_hold_req)
    );
  end else begin : g_no_fifo
    // Nothing pops without the collector, so no entry is kept and no hold raised.
    logic unused_fifo;

    assign unused_fifo = i_pop ^ i_pop_send;
    assign o_hold_req  = 1'b0;
    assign o_rec       = '0;
  end

  // APPLIED REPAIR
  // Only the power-on reset clears it, so functional traffic keeps its repair
  // through a core reset.
  repair_word_t repair_r;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      repair_r <= '0;
    end else if (i_repair_update) begin
      repair_r <= i_repair_word;
    end
  end

  assign o_repair = repair_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_test_access_in_functional :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stim_ce_r |-> test_mode_r)
  else $error("cmb_wrapper %0d: test access while in functional mode", INST_IDX);

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stim_we_r || stim_cmp_r) |-> (stim_ce_r && !(stim_we_r && stim_cmp_r)))
  else $error("cmb_wrapper %0d: more than one access in a cycle", INST_IDX);

  a_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (test_mode_r && o_mem_ce) |->
      ((32'(stim_fields_r.row) < ROWS) && (32'(stim_fields_r.bank) < BANKS)
        && (32'(stim_fields_r.col) < COLMUX)))
  else $error("cmb_wrapper %0d: memory address out of range", INST_IDX);

  a_write_data_in_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stim_we_r |-> (((test_wdata | stim_wmask_r) & ~WIDTH_MASK) == '0))
  else $error("cmb_wrapper %0d: write data above the instance width", INST_IDX);

  a_count_only_addressed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_cnt_req.valid && (32'(i_cnt_req.inst) == INST_IDX)) |=> (o_cnt == '0))
  else $error("cmb_wrapper %0d: count answered without its read", INST_IDX);

  a_flag_with_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_fail_flag && !o_cmp_valid) |-> $past(
      check_fail
  ))
  else $error("cmb_wrapper %0d: fail flag without a compare read or check", INST_IDX);

  a_no_compare_in_transparent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stim_cmp_r || stim_trans_read_r) |-> !(stim_cmp_r && stim_trans_read_r))
  else $error("cmb_wrapper %0d: transparent read sent to the compare", INST_IDX);

  a_bypass_off_in_transparent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_transparent
  ) |-> (!o_mem_ecc_bypass || !HAS_TRANSPARENT))
  else $error("cmb_wrapper %0d: ECC bypassed in a transparent run", INST_IDX);
`endif

endmodule
