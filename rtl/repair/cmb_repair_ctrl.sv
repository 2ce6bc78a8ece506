// Repair results, repair chain and retest hand-over.
module cmb_repair_ctrl
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,

    // registers 0x060 to 0x07F and 0x200 to 0x27F
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // run state
    input logic i_run_busy,
    input logic i_fuse_busy,
    input logic i_abort,  // accepted ABORT while busy
    input logic i_pass_start,  // a pass starts, verdicts of that pass return to not run
    input logic i_retest_pass,  // with i_pass_start: the pass is the retest pass
    input logic [NUM_INST-1:0] i_inst_sel,  // selection of the run
    input logic i_pass_end,  // test pass of a retest run has drained
    output logic o_retest_go,  // capture and update done, retest pass may start
    input logic i_grp_end,  // a group or an ending run has drained
    input logic i_rom_run,
    input logic i_aborted,
    input err_code_e i_err_code,
    output logic o_seal,  // the drained group ran its program to the end

    // analysis results, one per instance
    input  logic         [NUM_INST-1:0] i_ra_valid,
    input  logic         [NUM_INST-1:0] i_ra_busy,
    input  ra_verdict_e  [NUM_INST-1:0] i_ra_verdict,
    input  repair_word_t [NUM_INST-1:0] i_ra_word,
    output logic                        o_ra_valid,    // RA_STATUS.valid

    // applied repair in the wrappers, loaded from the segments on update
    input  repair_word_t [NUM_INST-1:0] i_applied,
    output logic                        o_update,
    output repair_word_t [NUM_INST-1:0] o_segment,
    output logic                        o_chain_busy,

    // fuse controller access to the segments
    input logic i_fuse_seg_clear,  // every segment to 0
    input logic i_fuse_seg_write,  // segment i_fuse_seg_inst takes i_fuse_seg_word
    input logic [INST_W-1:0] i_fuse_seg_inst,
    input repair_word_t i_fuse_seg_word,
    input logic i_fuse_update,  // apply every segment

    // PROGRAM source
    output logic         [NUM_INST-1:0] o_prog_qualify,
    input  logic         [  INST_W-1:0] i_prog_inst,
    output repair_word_t                o_prog_word
);

  localparam int unsigned CHAIN_W = NUM_INST * REPAIR_W;
  localparam int unsigned BIT_CNT_W = $clog2(REPAIR_W);
  localparam int unsigned SEG_IDX_W = clog2_min1(NUM_INST);
  localparam int unsigned CHAIN_CMD_W = 4;
  localparam int unsigned VERDICT_W = $bits(ra_verdict_e);
  localparam int unsigned VERDICTS_PER_REG = REG_DATA_W / VERDICT_W;
  localparam int unsigned WORD2_W = REPAIR_W - 2 * REG_DATA_W;
  localparam logic [BIT_CNT_W-1:0] LAST_BIT = BIT_CNT_W'(REPAIR_W - 1);
  localparam logic [SEG_IDX_W-1:0] LAST_SEG = SEG_IDX_W'(NUM_INST - 1);

  // REGISTER ADDRESSES
  localparam logic [REG_ADDR_W-1:0] REG_RA_STATUS = REG_RA_BASE + 10'h00;
  localparam logic [REG_ADDR_W-1:0] REG_RA_VERDICT_LO = REG_RA_BASE + 10'h01;
  localparam logic [REG_ADDR_W-1:0] REG_RA_VERDICT_HI = REG_RA_BASE + 10'h02;
  localparam logic [REG_ADDR_W-1:0] REG_RETEST_VERDICT_LO = REG_RA_BASE + 10'h03;
  localparam logic [REG_ADDR_W-1:0] REG_RETEST_VERDICT_HI = REG_RA_BASE + 10'h04;
  localparam logic [REG_ADDR_W-1:0] REG_CHAIN_CTRL = REG_RA_BASE + 10'h10;
  localparam logic [REG_ADDR_W-1:0] REG_CHAIN_STATUS = REG_RA_BASE + 10'h11;
  localparam logic [REG_ADDR_W-1:0] REG_CHAIN_INST = REG_RA_BASE + 10'h12;
  localparam logic [REG_ADDR_W-1:0] REG_CHAIN_WORD0 = REG_RA_BASE + 10'h14;
  localparam logic [REG_ADDR_W-1:0] REG_CHAIN_WORD1 = REG_RA_BASE + 10'h15;
  localparam logic [REG_ADDR_W-1:0] REG_CHAIN_WORD2 = REG_RA_BASE + 10'h16;
  localparam int unsigned REPAIR_WORD_SEL_W = 3;  // 0x200 to 0x27F share addr[9:7]
  localparam int unsigned REPAIR_WORD_IDX_W = 2;

  // RA_STATUS and CHAIN_STATUS bits
  localparam int unsigned RA_STATUS_VALID = 0;
  localparam int unsigned RA_STATUS_SEARCHING = 1;
  localparam int unsigned RA_STATUS_RETEST = 2;
  localparam int unsigned CHAIN_STATUS_BUSY = 0;
  localparam int unsigned CHAIN_STATUS_WINDOW = 1;
  localparam int unsigned CHAIN_STATUS_CAPTURED = 2;

  // REPAIR_WORD word 3 fields
  localparam int unsigned INFO_ROWS_LSB = 4;
  localparam int unsigned INFO_COLS_LSB = 8;

  // INSTANCE CONSTANTS
  typedef logic [MAX_INST-1:0][REG_DATA_W-1:0] info_table_t;

  // Spare counts of word 3, verdict bits left 0
  function automatic info_table_t info_table();
    info_table_t table_value = '0;
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      table_value[i][INFO_ROWS_LSB+:3] = cmb_cfg_pkg::INST[i].spare_rows;
      table_value[i][INFO_COLS_LSB+:2] = cmb_cfg_pkg::INST[i].spare_cols;
    end
    return table_value;
  endfunction

  localparam info_table_t INFO = info_table();

  // PASS TRACKING
  // START is seen through the rise of the run busy flag, one cycle before
  // i_pass_start, so that a read in that cycle already sees cleared results.
  logic run_busy_q_r;
  logic run_rise;
  logic run_begin;
  logic retest_begin;

  assign run_rise = i_run_busy & !run_busy_q_r;
  assign run_begin = run_rise | (i_pass_start & !i_retest_pass);
  assign retest_begin = i_pass_start & i_retest_pass;

  // GROUP SEAL
  // The drain that ends a ROM run, an aborted run or a run with an error seals
  // nothing. Its group did not finish, or no group ran and the scheduler's mask
  // still names the previous run's group.
  logic seal_allowed;
  logic run_cut;

  assign seal_allowed = !i_rom_run && !i_aborted && (i_err_code == ERR_NONE);
  assign o_seal = i_grp_end && seal_allowed;

  // An aborted run and errors 1 to 5 hold RA_STATUS.valid at 0 until the next
  // START, also when the analysis of a drained test pass completes later.
  assign run_cut = i_aborted || ((i_err_code != ERR_NONE) && (i_err_code != ERR_NO_INSTANCE));

  // VERDICTS
  ra_verdict_e [NUM_INST-1:0] test_verdict_r;
  ra_verdict_e [NUM_INST-1:0] retest_verdict_r;
  logic        [NUM_INST-1:0] sel_r;  // selection of the current pass
  logic                       rom_pass_r;  // the current pass is a ROM sweep
  logic                       retest_run_r;  // results belong to a retest pass
  logic                       valid_r;
  logic                       searching_r;
  logic                       all_in;

  // The analysis holds its result until the next pass start, so the cycles
  // of a pass start take nothing from it. A ROM run keeps RA_STATUS.valid at 0
  // even with INST_SEL = 0.
  assign all_in = !rom_pass_r && (&(i_ra_valid | ~sel_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_busy_q_r     <= 1'b0;
      test_verdict_r   <= {NUM_INST{RA_NOT_RUN}};
      retest_verdict_r <= {NUM_INST{RA_NOT_RUN}};
      sel_r            <= '1;
      rom_pass_r       <= 1'b0;
      retest_run_r     <= 1'b0;
      valid_r          <= 1'b0;
      searching_r      <= 1'b0;
    end else begin
      run_busy_q_r <= i_run_busy;

      if (i_pass_start) begin
        sel_r      <= i_inst_sel;
        rom_pass_r <= i_rom_run;
      end

      if (run_begin) begin
        retest_run_r <= 1'b0;
      end else if (retest_begin) begin
        retest_run_r <= 1'b1;
      end

      if (run_begin || i_pass_start) begin
        valid_r     <= 1'b0;
        searching_r <= 1'b0;
      end else begin
        valid_r     <= all_in;
        searching_r <= |i_ra_busy;
      end

      for (int unsigned i = 0; i < NUM_INST; i++) begin
        if (run_begin) begin
          test_verdict_r[i]   <= RA_NOT_RUN;
          retest_verdict_r[i] <= RA_NOT_RUN;
        end else if (retest_begin) begin
          retest_verdict_r[i] <= RA_NOT_RUN;
        end else if (i_ra_valid[i] && retest_run_r) begin
          retest_verdict_r[i] <= i_ra_verdict[i];
        end else if (i_ra_valid[i]) begin
          test_verdict_r[i] <= i_ra_verdict[i];
        end
      end
    end
  end

  // LATEST PASS
  ra_verdict_e  [NUM_INST-1:0] latest_verdict;
  repair_word_t [NUM_INST-1:0] latest_word;
  logic         [NUM_INST-1:0] take_merged;

  always_comb begin
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      latest_verdict[i] = retest_run_r ? retest_verdict_r[i] : test_verdict_r[i];
      latest_word[i] = (latest_verdict[i] != RA_NOT_RUN) ? i_ra_word[i] : '0;
      take_merged[i] = (latest_verdict[i] == RA_CLEAN) || (latest_verdict[i] == RA_REPAIRABLE);
    end
  end

  // PROGRAM SOURCE
  // The word is registered: it belongs to the i_prog_inst of the previous cycle.
  repair_word_t prog_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prog_word_r <= '0;
    end else if (32'(i_prog_inst) < NUM_INST) begin
      prog_word_r <= latest_word[SEG_IDX_W'(i_prog_inst)];
    end else begin
      prog_word_r <= '0;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      o_prog_qualify[i] = ((test_verdict_r[i] == RA_REPAIRABLE) ||
                           (retest_verdict_r[i] == RA_REPAIRABLE)) &&
                          (test_verdict_r[i] != RA_UNREPAIRABLE) &&
                          (retest_verdict_r[i] != RA_UNREPAIRABLE);
    end
  end

  assign o_prog_word = prog_word_r;

  // REGISTER DECODE
  logic                  req_write;
  logic [REG_ADDR_W-1:0] req_addr;
  logic [REG_DATA_W-1:0] req_wdata;
  logic                  ra_valid_view;

  assign req_write = i_reg_req.valid & i_reg_req.write;
  assign req_addr = i_reg_req.addr;
  assign req_wdata = i_reg_req.wdata;
  assign ra_valid_view = valid_r & !run_rise & !run_cut;

  // Chain commands
  logic [CHAIN_CMD_W-1:0] chain_cmd;
  logic                   chain_cmd_write;
  logic                   chain_cmd_refused;
  logic                   chain_cmd_accept;
  logic                   rotating_r;
  logic                   window_write;
  logic                   inst_write;

  assign chain_cmd = req_wdata[CHAIN_CMD_W-1:0];
  assign chain_cmd_write = req_write && (req_addr == REG_CHAIN_CTRL);
  assign chain_cmd_refused = i_run_busy || i_fuse_busy || o_chain_busy ||
                             ((chain_cmd & (chain_cmd - 1'b1)) != '0) ||
                             (chain_cmd[CHAIN_CAPTURE] && !ra_valid_view);
  assign chain_cmd_accept = chain_cmd_write && !chain_cmd_refused;

  // The window and CHAIN_INST hold still while a rotation uses them.
  assign window_write = req_write && !rotating_r &&
                        ((req_addr == REG_CHAIN_WORD0) || (req_addr == REG_CHAIN_WORD1) ||
                         (req_addr == REG_CHAIN_WORD2));
  assign inst_write = req_write && !rotating_r && (req_addr == REG_CHAIN_INST);

  // RETEST HAND-OVER
  typedef enum logic [2:0] {
    HO_IDLE,
    HO_WAIT,
    HO_CAPTURE,
    HO_UPDATE,
    HO_GO
  } handover_e;

  handover_e handover_r;
  logic      handover_stop;
  logic      handover_capture;
  logic      handover_update;
  logic      handover_busy;

  // The sequencer sees an accepted ABORT in the same cycle, so no update follows
  // it. A run that ends any other way drops the busy flag.
  assign handover_stop = i_abort || !i_run_busy;
  assign handover_capture = (handover_r == HO_CAPTURE) && !handover_stop;
  assign handover_update = (handover_r == HO_UPDATE) && !handover_stop;
  assign handover_busy = (handover_r == HO_CAPTURE) || (handover_r == HO_UPDATE) ||
                         (handover_r == HO_GO);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handover_r <= HO_IDLE;
    end else begin
      unique case (handover_r)
        HO_IDLE: begin
          if (i_pass_end) handover_r <= HO_WAIT;
        end
        HO_WAIT: begin
          if (handover_stop) handover_r <= HO_IDLE;
          else if (valid_r) handover_r <= HO_CAPTURE;
        end
        HO_CAPTURE: begin
          handover_r <= handover_stop ? HO_IDLE : HO_UPDATE;
        end
        HO_UPDATE: begin
          handover_r <= handover_stop ? HO_IDLE : HO_GO;
        end
        HO_GO:   handover_r <= HO_IDLE;
        default: handover_r <= HO_IDLE;
      endcase
    end
  end

  assign o_retest_go = (handover_r == HO_GO) && !handover_stop;

  // CHAIN CONTROL
  logic                 capture_cmd_r;
  logic                 update_cmd_r;
  logic                 replace_r;
  logic [BIT_CNT_W-1:0] bit_cnt_r;
  logic [SEG_IDX_W-1:0] seg_cnt_r;
  logic [   INST_W-1:0] chain_inst_r;
  logic                 window_valid_r;
  logic                 captured_r;
  logic                 capture_en;
  logic                 update_en;
  logic                 rotate_start;
  logic                 at_target;
  logic                 rotate_last;
  logic                 segments_changed;

  assign rotate_start = chain_cmd_accept && (chain_cmd[CHAIN_SHIFT] || chain_cmd[CHAIN_REPLACE]);
  assign capture_en = capture_cmd_r | handover_capture;
  assign update_en = update_cmd_r | handover_update;

  // When the last bit of a segment leaves, the rotated chain holds that segment
  // whole in its top slot.
  assign at_target = rotating_r && (bit_cnt_r == LAST_BIT) && (INST_W'(seg_cnt_r) == chain_inst_r);
  assign rotate_last = rotating_r && (bit_cnt_r == LAST_BIT) && (seg_cnt_r == LAST_SEG);
  assign segments_changed = capture_en | i_fuse_seg_clear | i_fuse_seg_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_cmd_r  <= 1'b0;
      update_cmd_r   <= 1'b0;
      rotating_r     <= 1'b0;
      replace_r      <= 1'b0;
      bit_cnt_r      <= '0;
      seg_cnt_r      <= '0;
      chain_inst_r   <= '0;
      window_valid_r <= 1'b0;
      captured_r     <= 1'b0;
    end else begin
      capture_cmd_r <= chain_cmd_accept & chain_cmd[CHAIN_CAPTURE];
      update_cmd_r  <= chain_cmd_accept & chain_cmd[CHAIN_UPDATE];

      // Rotation
      if (rotate_start) begin
        rotating_r <= 1'b1;
        replace_r  <= chain_cmd[CHAIN_REPLACE];
        bit_cnt_r  <= '0;
        seg_cnt_r  <= '0;
      end else if (rotate_last) begin
        rotating_r <= 1'b0;
      end else if (rotating_r && bit_cnt_r == LAST_BIT) begin
        bit_cnt_r <= '0;
        seg_cnt_r <= seg_cnt_r + 1'b1;
      end else if (rotating_r) begin
        bit_cnt_r <= bit_cnt_r + 1'b1;
      end

      if (inst_write) begin
        chain_inst_r <= req_wdata[INST_W-1:0];
      end

      // The window mirrors the segment of CHAIN_INST only until either changes.
      if (rotate_last) begin
        window_valid_r <= 32'(chain_inst_r) < NUM_INST;
      end else if (rotate_start || window_write || inst_write || segments_changed) begin
        window_valid_r <= 1'b0;
      end

      if (capture_en) begin
        captured_r <= 1'b1;
      end else if (o_update) begin
        captured_r <= 1'b0;
      end
    end
  end

  assign o_chain_busy = capture_cmd_r | update_cmd_r | rotating_r | handover_busy;

  // SEGMENTS
  repair_word_t [NUM_INST-1:0] seg_r;
  repair_word_t [NUM_INST-1:0] seg_nxt;
  logic         [ CHAIN_W-1:0] chain_bits;
  logic         [ CHAIN_W-1:0] rotated;
  repair_word_t                top_slot;
  repair_word_t                window_r;
  repair_word_t                window_nxt;

  // One bit per cycle leaves segment 0 and enters the top of segment N-1.
  assign chain_bits = seg_r;
  assign rotated    = {chain_bits[0], chain_bits[CHAIN_W-1:1]};
  assign top_slot   = rotated[CHAIN_W-1-:REPAIR_W];

  always_comb begin
    seg_nxt = seg_r;
    if (i_fuse_seg_clear) begin
      seg_nxt = '0;
    end else if (i_fuse_seg_write) begin
      if (32'(i_fuse_seg_inst) < NUM_INST) seg_nxt[SEG_IDX_W'(i_fuse_seg_inst)] = i_fuse_seg_word;
    end else if (capture_en) begin
      for (int unsigned i = 0; i < NUM_INST; i++) begin
        seg_nxt[i] = take_merged[i] ? i_ra_word[i] : i_applied[i];
      end
    end else if (rotating_r) begin
      seg_nxt = rotated;
      if (replace_r && at_target) seg_nxt[NUM_INST-1] = window_r;
    end
  end

  always_comb begin
    window_nxt = window_r;
    if (window_write) begin
      unique case (req_addr)
        REG_CHAIN_WORD0: window_nxt[0+:REG_DATA_W] = req_wdata;
        REG_CHAIN_WORD1: window_nxt[REG_DATA_W+:REG_DATA_W] = req_wdata;
        default: window_nxt[2*REG_DATA_W+:WORD2_W] = req_wdata[WORD2_W-1:0];
      endcase
    end else if (at_target && !replace_r) begin
      window_nxt = top_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_r    <= '0;
      window_r <= '0;
    end else begin
      seg_r    <= seg_nxt;
      window_r <= window_nxt;
    end
  end

  assign o_segment = seg_r;
  assign o_update  = update_en | i_fuse_update;

  // REGISTER READ
  typedef logic [MAX_INST-1:0][VERDICT_W-1:0] verdict_regs_t;
  typedef logic [MAX_INST-1:0][3:0][REG_DATA_W-1:0] repair_regs_t;

  verdict_regs_t                         test_view;
  verdict_regs_t                         retest_view;
  repair_regs_t                          repair_view;
  logic                                  repair_word_hit;
  logic          [           INST_W-1:0] repair_inst;
  logic          [REPAIR_WORD_IDX_W-1:0] repair_idx;
  logic          [       REG_DATA_W-1:0] ra_status;
  logic          [       REG_DATA_W-1:0] chain_status;
  logic                                  mapped;
  logic                                  read_only;
  logic          [       REG_DATA_W-1:0] read_value;

  // Entries past the instance count read as not run and 0. A read in the
  // cycle after START already sees the cleared results.
  always_comb begin
    test_view   = '1;
    retest_view = '1;
    repair_view = '0;
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      if (!run_rise) begin
        test_view[i] = test_verdict_r[i];
        retest_view[i] = retest_verdict_r[i];
        repair_view[i][0] = latest_word[i][0+:REG_DATA_W];
        repair_view[i][1] = latest_word[i][REG_DATA_W+:REG_DATA_W];
        repair_view[i][2] = REG_DATA_W'(latest_word[i][2*REG_DATA_W+:WORD2_W]);
        repair_view[i][3] = INFO[i] | REG_DATA_W'(latest_verdict[i]);
      end else begin
        repair_view[i][3] = INFO[i] | REG_DATA_W'(RA_NOT_RUN);
      end
    end
  end

  assign repair_word_hit = req_addr[REG_ADDR_W-1-:REPAIR_WORD_SEL_W] ==
                           REG_REPAIR_WORDS[REG_ADDR_W-1-:REPAIR_WORD_SEL_W];
  assign repair_inst = req_addr[REPAIR_WORD_IDX_W+:INST_W];
  assign repair_idx = req_addr[REPAIR_WORD_IDX_W-1:0];

  always_comb begin
    ra_status = '0;
    ra_status[RA_STATUS_VALID] = ra_valid_view;
    ra_status[RA_STATUS_SEARCHING] = searching_r & !run_rise;
    ra_status[RA_STATUS_RETEST] = retest_run_r & !run_rise;
  end

  always_comb begin
    chain_status = '0;
    chain_status[CHAIN_STATUS_BUSY] = o_chain_busy;
    chain_status[CHAIN_STATUS_WINDOW] = window_valid_r;
    chain_status[CHAIN_STATUS_CAPTURED] = captured_r;
  end

  always_comb begin
    mapped     = 1'b1;
    read_only  = 1'b1;
    read_value = '0;
    case (req_addr)
      REG_RA_STATUS:         read_value = ra_status;
      REG_RA_VERDICT_LO:     read_value = test_view[0+:VERDICTS_PER_REG];
      REG_RA_VERDICT_HI:     read_value = test_view[VERDICTS_PER_REG+:VERDICTS_PER_REG];
      REG_RETEST_VERDICT_LO: read_value = retest_view[0+:VERDICTS_PER_REG];
      REG_RETEST_VERDICT_HI: read_value = retest_view[VERDICTS_PER_REG+:VERDICTS_PER_REG];
      REG_CHAIN_CTRL:        read_only = 1'b0;
      REG_CHAIN_STATUS:      read_value = chain_status;
      REG_CHAIN_INST: begin
        read_value = REG_DATA_W'(chain_inst_r);
        read_only  = 1'b0;
      end
      REG_CHAIN_WORD0: begin
        read_value = window_r[0+:REG_DATA_W];
        read_only  = 1'b0;
      end
      REG_CHAIN_WORD1: begin
        read_value = window_r[REG_DATA_W+:REG_DATA_W];
        read_only  = 1'b0;
      end
      REG_CHAIN_WORD2: begin
        read_value = REG_DATA_W'(window_r[2*REG_DATA_W+:WORD2_W]);
        read_only  = 1'b0;
      end
      default: begin
        if (repair_word_hit) read_value = repair_view[repair_inst][repair_idx];
        else mapped = 1'b0;
      end
    endcase
  end

  always_comb begin
    o_reg_rsp       = REG_RSP_NONE;
    o_reg_rsp.hit   = i_reg_req.valid && mapped;
    o_reg_rsp.rdata = read_value;
    if (req_write && mapped) begin
      o_reg_rsp.err = read_only ||
                      ((req_addr == REG_CHAIN_CTRL) && chain_cmd_refused) ||
                      ((req_addr != REG_CHAIN_CTRL) && rotating_r);
    end
  end

  assign o_ra_valid = ra_valid_view;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned BUSY_LIMIT = CHAIN_W + 8;

  int unsigned                 busy_cycles;
  repair_word_t [NUM_INST-1:0] seg_before;
  logic         [NUM_INST-1:0] seg_kept;
  logic                        run_cut_q_r;
  logic         [NUM_INST-1:0] cut_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_chain_busy) busy_cycles <= 0;
    else busy_cycles <= busy_cycles + 1;
  end

  always_ff @(posedge i_clk) begin
    if (!rotating_r) seg_before <= seg_r;
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      seg_kept[i] = (seg_nxt[i] == seg_before[i]) ||
                    (replace_r && (32'(chain_inst_r) == i) && (seg_nxt[i] == window_r));
    end
  end

  // Selected instances without a seal when the run was cut must never show a
  // verdict of that pass.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) run_cut_q_r <= 1'b0;
    else run_cut_q_r <= run_cut;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || run_begin || i_pass_start) cut_open_r <= '0;
    else if (run_cut && !run_cut_q_r) cut_open_r <= sel_r & ~(i_ra_busy | i_ra_valid);
  end

  a_command_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {capture_cmd_r, update_cmd_r, rotating_r, handover_busy}
  ))
  else $error("two chain operations at once");

  a_fuse_not_in_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_fuse_seg_clear || i_fuse_seg_write || i_fuse_update) |-> !o_chain_busy)
  else $error("fuse segment access while the chain is busy");

  a_fuse_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_fuse_seg_clear, i_fuse_seg_write, i_fuse_update}
  ))
  else $error("two fuse segment accesses at once");

  a_segments_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(segments_changed || rotating_r) |=> $stable(
      seg_r
  ))
  else $error("segments changed without capture, rotation or fuse write");

  a_rotation_restores :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rotate_last |-> (&seg_kept))
  else $error("rotation did not return the segments");

  a_update_applies_segments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_update |=> i_applied == $past(
      o_segment
  ))
  else $error("applied repair differs from the segments");

  a_retest_go_after_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retest_go |-> $past(handover_update))
  else $error("retest started without an update");

  a_pass_end_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_end |-> handover_r == HO_IDLE)
  else $error("pass end during a hand-over");

  a_busy_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_cycles <= BUSY_LIMIT)
  else $error("chain busy too long");

  a_err_only_on_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.err |-> o_reg_rsp.hit)
  else $error("error answered for an address of another block");

  a_no_command_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_cmd_accept |-> !i_run_busy)
  else $error("chain command accepted during a run");

  a_cut_run_not_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_cut |-> !o_ra_valid)
  else $error("RA_STATUS.valid set after an aborted or failed run");

  a_cut_pass_no_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ra_valid & cut_open_r) == '0)
  else $error("verdict of a pass cut by ABORT or an error");

  a_no_seal_at_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_cut |-> !o_seal)
  else $error("group sealed in an aborted or failed run");

  a_rom_pass_not_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rom_pass_r |-> (i_ra_valid == '0) && !valid_r)
  else $error("analysis result in a ROM run");

  for (genvar i = 0; i < NUM_INST; i++) begin : g_inst_checks
    a_valid_in_selection :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_ra_valid[i]) |-> sel_r[i])
    else $error("analysis result of an instance outside the selection");

    a_valid_has_verdict :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ra_valid[i] |-> i_ra_verdict[i] != RA_NOT_RUN)
    else $error("analysis valid without a verdict");

    a_word_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ra_valid[i] && !i_pass_start) |=> i_ra_valid[i] && $stable(
        i_ra_word[i]
    ))
    else $error("analysis result changed before the next pass start");

    a_retest_applies_analysis :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (handover_update && take_merged[i]) |-> o_segment[i] == i_ra_word[i])
    else $error("retest applies a word other than the analyzed one");
  end
`endif

endmodule
