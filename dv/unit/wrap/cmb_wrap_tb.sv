// Unit testbench of the memory wrapper for one instance of the build.
module cmb_wrap_tb;

  import cmb_pkg::*;

  parameter int unsigned INST_IDX = 0;
  parameter int unsigned SEED = 1;

  // INSTANCE SHAPE
  // Widths and sequences below follow the specification, not the RTL.
  localparam inst_cfg_t CFG = cmb_cfg_pkg::INST[INST_IDX];
  localparam int DEPTH = int'(CFG.depth);
  localparam int BANKS = int'(CFG.banks);
  localparam int ROWS = int'(CFG.rows);
  localparam int COLMUX = int'(CFG.colmux);
  localparam int WIDTH = int'(CFG.width);
  localparam int RL = int'(CFG.read_lat);
  localparam bit ECC = CFG.ecc;
  localparam bit BYTE_WRITE = CFG.byte_write;

  function automatic int field_width(input int count);
    int w;
    w = 0;
    while ((1 << w) < count) w++;
    return w;
  endfunction

  localparam int BANK_W = field_width(BANKS);
  localparam int ROW_W = field_width(ROWS);
  localparam int COL_W = field_width(COLMUX);
  localparam int AW = BANK_W + ROW_W + COL_W;
  localparam int WORDS = 1 << AW;

  // Transparent runs: lanes of 32 bits, and the turnaround G from the
  // largest read latency of the build
  localparam bit HAS_TRANSPARENT = cmb_cfg_pkg::HAS_TRANSPARENT;
  localparam int LANES = (WIDTH + 31) / 32;

  function automatic int build_gap();
    int r;
    r = 0;
    for (int i = 0; i < int'(cmb_cfg_pkg::NUM_INST); i++) begin
      if (int'(cmb_cfg_pkg::INST[i].read_lat) > r) r = int'(cmb_cfg_pkg::INST[i].read_lat);
    end
    return r + 1;
  endfunction

  localparam int GAP = build_gap();

  // The slot reaches the memory port when the two compare stages and the read
  // latency remain before the fail flag.
  localparam int FLAG_LAT = WRAP_FLAG_LAT;
  localparam int MEM_LAT = WRAP_FLAG_LAT - WRAP_CMP_LAT - RL;
  localparam int RING = 32;

  // Fail FIFO flow control. A hold seen in cycle c stops the slots at the
  // wrapper input from cycle c + ISSUE_LAT (return tree, root register,
  // fabric), and every slot already past that point can still push. The hold
  // request follows the entry count, one cycle late, and the collector's pops
  // arrive POP_LAT cycles after their push at the earliest.
  localparam bit HAS_DIAG = cmb_cfg_pkg::HAS_DIAG;
  localparam int NUM_INST = cmb_cfg_pkg::NUM_INST;
  localparam int ISSUE_LAT = RETURN_LAT + 1 + fabric_levels(NUM_INST);
  localparam int HOLD_WINDOW = hold_window(NUM_INST);
  localparam int POP_LAT = push_pop_lat(NUM_INST);
  localparam int FIFO_DEPTH = fail_fifo_depth(NUM_INST);
  localparam int HOLD_LEVEL = FIFO_DEPTH - HOLD_WINDOW + 1;
  localparam int CASE_CYCLES = 4_000_000;  // watchdog per case

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  logic por_n;
  logic transparent;
  slot_t slot;
  logic member;
  logic test_mode;
  logic [17:0] byte_mask;
  logic fail_flag;
  logic hold_req;
  logic cmp_valid;
  logic [DATA_W_MAX-1:0] cmp_bits;
  mem_addr_t cmp_addr;
  tag_t cmp_tag;
  bg_t cmp_bg;
  logic mem_ce;
  logic mem_we;
  logic [ADDR_W_MAX-1:0] mem_addr;
  logic [DATA_W_MAX-1:0] mem_wdata;
  logic [DATA_W_MAX-1:0] mem_wmask;
  logic mem_ecc_bypass;
  logic [DATA_W_MAX-1:0] mem_rdata;
  logic fn_ce;
  logic fn_we;
  logic [ADDR_W_MAX-1:0] fn_addr;
  logic [DATA_W_MAX-1:0] fn_wdata;
  logic [DATA_W_MAX-1:0] fn_wmask;
  logic [DATA_W_MAX-1:0] fn_rdata;
  logic dut_test_mode;
  repair_word_t repair;
  logic fifo_pop;
  logic pop_send;
  fail_entry_t rec;
  cnt_req_t cnt_req;
  logic [WRAP_WORD_W-1:0] cnt;

  cmb_wrapper #(
      .INST_IDX(INST_IDX)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_por_n         (por_n),
      .i_slot          (slot),
      .i_member        (member),
      .i_test_mode     (test_mode),
      .i_byte_mask     (byte_mask),
      .i_transparent   (transparent),
      .o_fail_flag     (fail_flag),
      .o_hold_req      (hold_req),
      .o_cmp_valid     (cmp_valid),
      .o_cmp_bits      (cmp_bits),
      .o_cmp_addr      (cmp_addr),
      .o_cmp_tag       (cmp_tag),
      .o_cmp_bg        (cmp_bg),
      .i_pop           (fifo_pop),
      .i_pop_send      (pop_send),
      .o_rec           (rec),
      .i_cnt_req       (cnt_req),
      .o_cnt           (cnt),
      .i_repair_update (1'b0),
      .i_repair_word   ('0),
      .o_mem_ce        (mem_ce),
      .o_mem_we        (mem_we),
      .o_mem_addr      (mem_addr),
      .o_mem_wdata     (mem_wdata),
      .o_mem_wmask     (mem_wmask),
      .o_mem_ecc_bypass(mem_ecc_bypass),
      .i_mem_rdata     (mem_rdata),
      .i_fn_ce         (fn_ce),
      .i_fn_we         (fn_we),
      .i_fn_addr       (fn_addr),
      .i_fn_wdata      (fn_wdata),
      .i_fn_wmask      (fn_wmask),
      .o_fn_rdata      (fn_rdata),
      .o_test_mode     (dut_test_mode),
      .o_repair        (repair)
  );

  cmb_wrap_tb_mem #(
      .WIDTH   (WIDTH),
      .AW      (AW),
      .ROWS    (ROWS),
      .ROW_W   (ROW_W),
      .COL_W   (COL_W),
      .READ_LAT(RL),
      .ECC     (ECC)
  ) u_mem (
      .i_clk       (clk),
      .i_ce        (mem_ce),
      .i_we        (mem_we),
      .i_addr      (mem_addr),
      .i_wdata     (mem_wdata),
      .i_wmask     (mem_wmask),
      .i_ecc_bypass(mem_ecc_bypass),
      .o_rdata     (mem_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE
  logic [143:0] width_mask;
  logic [143:0] gold[WORDS];

  function automatic logic [143:0] byte_bits(input logic [17:0] mask);
    /* verilator no_inline_task */
    logic [143:0] bits;
    for (int b = 0; b < 144; b++) bits[b] = mask[b/8];
    return bits;
  endfunction

  function automatic int pack_addr(input int bank, input int row, input int col);
    return (bank << (ROW_W + COL_W)) | (row << COL_W) | col;
  endfunction

  // Address of index k of an element for this instance, or not live
  function automatic void ref_addr(input addr_mode_e mode, input bit order, input bit dir,
                                   input int pow_bit, input int k, output bit live, output int bank,
                                   output int row, output int col);
    /* verilator no_inline_task */
    int n;
    int s;
    int p;
    int i;
    n = (mode == AM_LINEAR) ? DEPTH : WORDS;
    live = 1'b0;
    bank = 0;
    row = 0;
    col = 0;
    if (k >= n) return;
    s = dir ? n - 1 - k : k;
    if (mode == AM_LINEAR) begin
      if (!order) begin
        col = s % COLMUX;
        row = (s / COLMUX) % ROWS;
      end else begin
        row = s % ROWS;
        col = (s / ROWS) % COLMUX;
      end
      bank = s / (COLMUX * ROWS);
      live = 1'b1;
    end else begin
      if (mode == AM_COMPLEMENT) begin
        p = (s % 2 == 0) ? s / 2 : (~(s / 2)) & (n - 1);
      end else begin
        i = (pow_bit >= AW) ? 0 : pow_bit;
        p = ((s << i) | (s >> (AW - i))) & (n - 1);
      end
      if (!order) begin
        col = p % COLMUX;
        row = (p / COLMUX) % (1 << ROW_W);
      end else begin
        row = p % (1 << ROW_W);
        col = (p >> ROW_W) % COLMUX;
      end
      bank = p >> (ROW_W + COL_W);
      live = (row < ROWS);
    end
  endfunction

  function automatic logic [143:0] ref_bg(input bg_t bg, input bit pol, input int bank,
                                          input int row, input int col);
    /* verilator no_inline_task */
    logic [143:0] data;
    bit pc;
    bit pr;
    bit v;
    int plin;
    data = '0;
    plin = pack_addr(bank, row, col);
    pr   = row[0];
    for (int b = 0; b < WIDTH; b++) begin
      pc = (COLMUX % 2 == 0) ? CFG.col_map[col][0] : (CFG.bit_map[b][0] ^ CFG.col_map[col][0]);
      case (bg.pattern)
        PAT_SOLID:       v = 1'b0;
        PAT_CHECKER:     v = pr ^ pc;
        PAT_ROW_STRIPE:  v = pr;
        PAT_COL_STRIPE:  v = pc;
        PAT_WALK_ONES:   v = (b == int'(bg.walk));
        PAT_WALK_ZEROS:  v = (b != int'(bg.walk));
        PAT_ADDR_UNIQUE: v = (AW == 0) ? 1'b0 : plin[b%((AW==0)?1 : AW)];
        default:         v = bg.lfsr[b%32];
      endcase
      data[b] = v ^ pol;
    end
    return data;
  endfunction

  // SCOREBOARD RINGS
  // Port ring: expected test access per cycle. Compare ring: expected results.
  typedef struct {
    bit valid;
    bit we;
    bit cmp;
    int addr;
    logic [143:0] data;
    logic [143:0] wmask;
    mem_addr_t fields;
    tag_t tag;
    bg_t bg;
    tmode_e tmode;
    bit trans_read;  // loads the content register
    bit trans_cmp;  // steps a signature
    bit trans_write;  // writes the content register
    logic [143:0] trans_mask;  // 0 for pol 0, ~B within the width for pol 1
  } port_exp_t;

  typedef struct {
    bit valid;
    bit clear;
    logic [143:0] bits;
    mem_addr_t fields;
    tag_t tag;
    bg_t bg;
    bit check;
    bit sig_step;
    bit sig_pred;
    logic [143:0] sig_data;
  } cmp_exp_t;

  typedef struct {
    bit valid;
    bit directed;
    logic [143:0] data;
  } fn_exp_t;

  port_exp_t port_ring[RING];
  cmp_exp_t cmp_ring[RING];
  fn_exp_t fn_ring[RING];
  bit unmark_ring[RING];  // check or close slot at the stimulus stage

  int cyc;
  bit cnt_exp_own;
  bit check_en;
  bit first_checked;
  bit exp_tm;
  int exp_count;
  logic [17:0] tb_byte_mask;

  // Observations for directed checks
  int test_accesses;
  logic [143:0] fn_seen;
  bit fn_directed;  // functional inputs of this cycle come from a command
  int flags_seen;
  int last_flag_addr;
  logic [143:0] last_flag_bits;

  // Fail FIFO reference: entries in push order, hold seen per cycle
  fail_entry_t fifo_exp[$];
  int fifo_push_cyc[$];
  bit hold_ring[RING];
  int holds_seen;
  int fifo_pushes;
  int fifo_pops;
  int fifo_peak;
  int records_seen;
  bit hold_exp;
  fail_entry_t rec_exp;

  // Word reads: the answer expected in the next cycle, and the last answer
  // of each word of this instance
  logic [31:0] cnt_exp;
  int cnt_exp_word;
  int cnt_seen;
  logic [31:0] word_seen[16];
  int words_read[16];

  // Transparent reference: content register, signatures, mark and content lost
  logic [143:0] ref_keep;
  logic [31:0] ref_pred[LANES];
  logic [31:0] ref_test[LANES];
  bit ref_marked;
  bit ref_lost;
  bit exp_trans;
  int checks_failed;
  int trans_writes;

  int errors;
  int case_errors;
  int passed;
  int failed;

  task automatic report(input string what);
    errors++;
    if (errors <= 20) $display("  mismatch cycle %0d: %s", cyc, what);
  endtask

  function automatic void clear_rings();
    for (int i = 0; i < RING; i++) begin
      port_ring[i].valid = 1'b0;
      cmp_ring[i].valid = 1'b0;
      cmp_ring[i].clear = 1'b0;
      cmp_ring[i].check = 1'b0;
      cmp_ring[i].sig_step = 1'b0;
      unmark_ring[i] = 1'b0;
    end
  endfunction

  // MISR of the specification, one lane
  function automatic logic [31:0] misr(input logic [31:0] m, input logic [31:0] d);
    return ({m[30:0], 1'b0} ^ (m[31] ? 32'h04C1_1DB7 : 32'h0)) ^ d;
  endfunction

  function automatic void seed_signatures();
    for (int k = 0; k < LANES; k++) begin
      ref_pred[k] = 32'hFFFF_FFFF;
      ref_test[k] = 32'hFFFF_FFFF;
    end
  endfunction

  function automatic bit signatures_differ();
    for (int k = 0; k < LANES; k++) if (ref_pred[k] != ref_test[k]) return 1'b1;
    return 1'b0;
  endfunction

  // Word of this instance as the specification defines it
  function automatic logic [31:0] word_value(input int word);
    if (word == 14) return 32'(exp_count);
    if (!HAS_TRANSPARENT) return '0;
    if (word < LANES) return ref_pred[word];
    if (word >= 8 && word - 8 < LANES) return ref_test[word-8];
    if (word == 15) return 32'(ref_lost);
    return '0;
  endfunction

  // CYCLE CHECK
  // Runs on the rising edge that ends cycle cyc, so it sees the outputs of
  // that cycle and applies the access to the reference memory.
  always @(posedge clk) begin
    port_exp_t pe;
    cmp_exp_t ce;
    logic [143:0] word;
    int slot_idx;
    bit exp_ce;
    bit exp_we;
    int exp_addr;
    logic [143:0] exp_wdata;
    logic [143:0] exp_wmask;
    bit exp_bypass;
    bit exp_flag;
    bit arriving;
    slot_idx = cyc % RING;

    // Before the first reset edge the mux state is unknown, so whatever the
    // memory saw in that cycle is not counted.
    if (check_en && !first_checked) begin
      u_mem.range_errors = 0;
      first_checked = 1'b1;
    end
    if (check_en) begin
      pe = port_ring[slot_idx];
      port_ring[slot_idx].valid = 1'b0;

      // memory port
      if (exp_tm) begin
        exp_ce = pe.valid;
        exp_we = pe.valid && pe.we;
        exp_addr = pe.addr;
        exp_wdata = pe.trans_write ? (ref_keep ^ pe.trans_mask) & width_mask : pe.data;
        exp_wmask = pe.wmask;
      end else begin
        exp_ce = fn_ce;
        exp_we = fn_we;
        exp_addr = int'(fn_addr) & (WORDS - 1);
        exp_wdata = fn_wdata & width_mask;
        exp_wmask = fn_wmask & width_mask;
      end
      if (mem_ce !== exp_ce) report($sformatf("ce %0b expected %0b", mem_ce, exp_ce));
      if (exp_ce) begin
        if (mem_we !== exp_we) report($sformatf("we %0b expected %0b", mem_we, exp_we));
        if (int'(mem_addr) != exp_addr)
          report($sformatf("addr %0h expected %0h", mem_addr, exp_addr));
        if (exp_we && (mem_wmask !== exp_wmask)) report("write mask");
        if (exp_we && (mem_wdata & exp_wmask) !== (exp_wdata & exp_wmask)) begin
          report($sformatf("write data %h expected %h", mem_wdata, exp_wdata));
        end
      end
      if (dut_test_mode !== exp_tm) report("test mode");
      exp_bypass = ECC && exp_tm && !(HAS_TRANSPARENT && exp_trans);
      if (mem_ecc_bypass !== exp_bypass) report("ecc bypass");
      if (repair !== '0) report("repair driven");
      if (exp_tm && mem_ce) test_accesses++;

      // reference memory
      if (exp_ce && exp_addr < WORDS) begin
        if (exp_we) begin
          gold[exp_addr] = (gold[exp_addr] & ~exp_wmask) | (exp_wdata & exp_wmask);
          if (exp_tm && pe.trans_write) trans_writes++;
        end else begin
          word = u_mem.read_word(exp_addr, gold[exp_addr], exp_bypass);
          if (exp_tm && pe.trans_read) ref_keep = (word ^ pe.trans_mask) & width_mask;
          if (exp_tm && pe.trans_cmp) begin
            cmp_ring[(cyc+RL+WRAP_CMP_LAT)%RING].sig_step = 1'b1;
            cmp_ring[(cyc+RL+WRAP_CMP_LAT)%RING].sig_pred = (pe.tmode == TM_PREDICT);
            cmp_ring[(cyc+RL+WRAP_CMP_LAT)%RING].sig_data =
                ((pe.tmode == TM_PREDICT) ? word ^ pe.trans_mask : word) & width_mask &
                byte_bits(tb_byte_mask);
          end
          if (exp_tm && pe.cmp) begin
            cmp_ring[(cyc+RL+WRAP_CMP_LAT)%RING].valid = 1'b1;
            cmp_ring[(cyc+RL+WRAP_CMP_LAT)%RING].bits = (word ^ pe.data) & width_mask &
                byte_bits(tb_byte_mask);
            cmp_ring[(cyc+RL+WRAP_CMP_LAT)%RING].fields = pe.fields;
            cmp_ring[(cyc+RL+WRAP_CMP_LAT)%RING].tag = pe.tag;
            cmp_ring[(cyc+RL+WRAP_CMP_LAT)%RING].bg = pe.bg;
          end
          if (!exp_tm) begin
            fn_ring[(cyc+RL)%RING].valid = 1'b1;
            fn_ring[(cyc+RL)%RING].directed = fn_directed;
            fn_ring[(cyc+RL)%RING].data = word;
          end
        end
      end

      // compare outputs; the signatures are seeded and stepped one cycle
      // before the flag of their slot, the check compares them in that cycle
      ce = cmp_ring[slot_idx];
      cmp_ring[slot_idx].valid = 1'b0;
      cmp_ring[slot_idx].clear = 1'b0;
      cmp_ring[slot_idx].check = 1'b0;
      cmp_ring[slot_idx].sig_step = 1'b0;
      exp_flag = ce.valid && (ce.bits != '0);
      if (HAS_TRANSPARENT) begin
        if (ce.clear) seed_signatures();
        if (ce.sig_step) begin
          for (int k = 0; k < LANES; k++) begin
            if (ce.sig_pred) ref_pred[k] = misr(ref_pred[k], ce.sig_data[32*k+:32]);
            else ref_test[k] = misr(ref_test[k], ce.sig_data[32*k+:32]);
          end
        end
        if (ce.check && signatures_differ()) begin
          exp_flag = 1'b1;
          checks_failed++;
        end
      end
      if (cmp_valid !== ce.valid)
        report($sformatf("cmp_valid %0b expected %0b", cmp_valid, ce.valid));
      if (fail_flag !== exp_flag) begin
        report($sformatf("fail flag %0b expected %0b", fail_flag, exp_flag));
      end
      if (ce.valid) begin
        if (cmp_bits !== ce.bits) report($sformatf("cmp bits %h expected %h", cmp_bits, ce.bits));
        if (cmp_addr !== ce.fields)
          report($sformatf("cmp addr %h expected %h", cmp_addr, ce.fields));
        if (cmp_tag !== ce.tag) report("cmp tag");
        if (cmp_bg !== ce.bg) report("cmp bg");
      end else if (cmp_bits !== '0) begin
        report("cmp bits without compare");
      end
      if (cnt !== cnt_exp) begin
        report($sformatf("word %0d answer %h expected %h", cnt_exp_word, cnt, cnt_exp));
      end
      if (cnt_exp_own) begin
        word_seen[cnt_exp_word] = cnt;
        words_read[cnt_exp_word]++;
        if (cnt_exp_word == 14) cnt_seen = int'(cnt);
      end
      cnt_exp_own = cnt_req.valid && int'(cnt_req.inst) == INST_IDX;
      cnt_exp_word = int'(cnt_req.word);
      cnt_exp = cnt_exp_own ? word_value(cnt_exp_word) : '0;
      if (fail_flag) begin
        flags_seen++;
        last_flag_addr = pack_addr(int'(cmp_addr.bank), int'(cmp_addr.row), int'(cmp_addr.col));
        last_flag_bits = cmp_bits;
      end
      if (ce.clear || cnt_req.clear) exp_count = exp_flag ? 1 : 0;
      else if (exp_flag && exp_count < 65535) exp_count++;

      // functional read data
      if (fn_ring[slot_idx].valid) begin
        if (fn_ring[slot_idx].directed) fn_seen = fn_rdata & width_mask;
        if ((fn_rdata & width_mask) !== fn_ring[slot_idx].data) begin
          report($sformatf("fn rdata %h expected %h", fn_rdata & width_mask, fn_ring[slot_idx].data
                 ));
        end
      end
      fn_ring[slot_idx].valid = 1'b0;

      // fail FIFO, one entry per failing compare read, hold from the count
      // of the cycle before, a record in the cycle after each pop with send
      if (hold_req !== hold_exp) begin
        report($sformatf("hold request %0b expected %0b", hold_req, hold_exp));
      end
      if (rec !== rec_exp) begin
        report($sformatf("record %h expected %h", rec, rec_exp));
      end
      if (rec != '0) records_seen++;
      rec_exp = '0;
      if (fifo_pop) begin
        if (fifo_exp.size() == 0) begin
          report("pop of an empty fail FIFO");
        end else begin
          if (pop_send) rec_exp = fifo_exp[0];
          void'(fifo_exp.pop_front());
          void'(fifo_push_cyc.pop_front());
          fifo_pops++;
        end
      end
      if (HAS_DIAG && ce.valid && ce.bits != '0) begin
        fifo_exp.push_back(fail_entry_t'{addr: ce.fields, bits: ce.bits});
        fifo_push_cyc.push_back(cyc);
        fifo_pushes++;
        if (fifo_exp.size() > fifo_peak) fifo_peak = fifo_exp.size();
        if (fifo_exp.size() > FIFO_DEPTH) report("fail FIFO overflow");
      end
      hold_exp = HAS_DIAG && (fifo_exp.size() >= HOLD_LEVEL);
      if (u_mem.range_errors != 0) begin
        report("memory saw an address out of range");
        u_mem.range_errors = 0;
      end
    end

    hold_ring[slot_idx] = (hold_req === 1'b1);
    if (hold_req === 1'b1) holds_seen++;

    // mark and content lost, on the power-on reset
    arriving = HAS_TRANSPARENT && member && (slot.tmode == TM_TEST);
    if (!por_n) begin
      ref_marked = 1'b0;
      ref_lost   = 1'b0;
    end else if (!rst_n) begin
      ref_lost   = ref_lost || ref_marked || arriving;
      ref_marked = 1'b0;
    end else begin
      ref_marked = arriving || (ref_marked && !unmark_ring[slot_idx]);
      if (cnt_req.valid && int'(cnt_req.inst) == INST_IDX && cnt_req.word == 4'd15 &&
          cnt_req.lost_clear)
        ref_lost = 1'b0;
    end
    unmark_ring[slot_idx] = 1'b0;

    // reset flushes everything after this cycle
    if (!rst_n) begin
      clear_rings();
      seed_signatures();
      fifo_exp.delete();
      fifo_push_cyc.delete();
      exp_count = 0;
      hold_exp = 1'b0;
      rec_exp = '0;
      cnt_exp = '0;
      cnt_exp_own = 1'b0;
      check_en = 1'b1;
    end
    exp_tm = rst_n && test_mode;
    exp_trans = rst_n && transparent;
    cyc++;
  end

  // DRIVER
  // One process drives every input on the falling edge. The ring entries it
  // writes belong to cycles that the checker has not reached yet.
  typedef struct {
    addr_mode_e mode;
    bit order;
    bit dir;
    int pow_bit;
    int last_op;
    op_t ops[MAX_OPS];
    int hammer;
    int length;
    bg_t bg;
    bit mem_member;
    int pc;
    int iter;
    tmode_e tmode;
  } elem_t;

  typedef enum {
    CMD_ELEMENT,
    CMD_IDLE,
    CMD_CLEAR,
    CMD_RESET,
    CMD_POR,
    CMD_FN,
    CMD_COUNT_CLEAR,
    CMD_WORD,
    CMD_PASS,
    CMD_TMODE_SLOT
  } cmd_kind_e;

  typedef struct {
    cmd_kind_e kind;
    elem_t e;
    int count;
    bit mem_member;
    bit test_mode_after;  // reset: test mode in the first cycle after it
    bit fn_we;
    int fn_addr;
    logic [143:0] fn_data;
    tmode_e tmode;  // pass, or the check or close slot
    int word_inst;
    int word;
    bit lost_clear;
  } cmd_t;

  cmd_t cmd_q[$];
  int pending;
  int hold_pct;
  int pop_pct;  // collector pops the head this often, in percent
  int pop_age;  // or, when not 0, pops each entry this many cycles after its push
  int send_pct;  // a pop sends its entry as a record this often
  int cnt_read_pct;  // a count read goes out this often, mostly to this instance
  bit cnt_clear_now;
  bit obey_hold;
  bit tm_prev;
  bit want_rst_n;
  bit want_por_n;
  bit want_test_mode;
  tmode_e pass_tmode;  // carried by idle slots
  bit word_fixed;
  cmd_t word_cmd;
  bit fn_force;
  bit fn_fixed;
  cmd_t fn_cmd;

  function automatic bit coin();
    return ($urandom_range(99) < 50);
  endfunction

  function automatic logic [143:0] noise();
    logic [159:0] bits;
    bits = {$urandom, $urandom, $urandom, $urandom, $urandom};
    return bits[143:0];
  endfunction

  // Random functional traffic; out-of-range addresses only where the mux
  // must already ignore them
  task automatic drive_fn();
    bit wild;
    int row;
    wild = test_mode && tm_prev;
    row = $urandom_range(ROWS - 1);
    fn_ce = fn_force || ($urandom_range(99) < 50);
    fn_we = coin();
    fn_addr = wild ? ADDR_W_MAX'($urandom) :
        ADDR_W_MAX'(pack_addr($urandom_range(BANKS - 1), row, $urandom_range(COLMUX - 1)));
    fn_wdata = noise();
    fn_wmask = noise();
    fn_directed = fn_fixed;
    if (fn_fixed) begin
      fn_ce = 1'b1;
      fn_we = fn_cmd.fn_we;
      fn_addr = ADDR_W_MAX'(fn_cmd.fn_addr);
      fn_wdata = fn_cmd.fn_data;
      fn_wmask = '1;
    end
    fn_force = 1'b0;
    fn_fixed = 1'b0;
    tm_prev  = test_mode;
  endtask

  task automatic drive(input slot_t s, input bit mem_member, input bit live, input int bank,
                       input int row, input int col);
    int t;
    port_exp_t pe;
    @(negedge clk);
    t = cyc;
    rst_n = want_rst_n;
    por_n = want_por_n;
    test_mode = want_test_mode;
    slot = s;
    member = mem_member;
    if (pop_age != 0) begin
      fifo_pop = want_rst_n && (fifo_exp.size() != 0) && (t - fifo_push_cyc[0] >= pop_age);
    end else begin
      fifo_pop = want_rst_n && (fifo_exp.size() != 0) && (pop_pct >= 100 || (pop_pct > 0 &&
          $urandom_range(99) < pop_pct));
    end
    pop_send = fifo_pop && ($urandom_range(99) < send_pct);
    cnt_req.valid = want_rst_n && ($urandom_range(99) < cnt_read_pct);
    cnt_req.inst = ($urandom_range(3) != 0) ? INST_W'(INST_IDX) : INST_W'($urandom_range(31));
    cnt_req.word = ($urandom_range(3) != 0) ? 4'd14 : 4'($urandom_range(15));
    cnt_req.lost_clear = 1'b0;
    if (word_fixed) begin
      cnt_req.valid = 1'b1;
      cnt_req.inst = INST_W'(word_cmd.word_inst);
      cnt_req.word = 4'(word_cmd.word);
      cnt_req.lost_clear = word_cmd.lost_clear;
    end
    word_fixed = 1'b0;
    cnt_req.clear = cnt_clear_now;
    cnt_clear_now = 1'b0;
    drive_fn();
    if (mem_member && live && s.kind != OP_IDLE) begin
      pe.valid = 1'b1;
      pe.we = (s.kind == OP_WRITE);
      pe.tmode = HAS_TRANSPARENT ? s.tmode : TM_OFF;
      pe.cmp = (s.kind == OP_READ) && (pe.tmode == TM_OFF);
      pe.trans_read = (pe.tmode == TM_PREDICT || pe.tmode == TM_TEST) && (s.kind != OP_WRITE);
      pe.trans_cmp = (pe.tmode == TM_PREDICT || pe.tmode == TM_TEST) && (s.kind == OP_READ);
      pe.trans_write = (pe.tmode == TM_TEST) && (s.kind == OP_WRITE);
      pe.trans_mask = (pe.tmode != TM_OFF && s.pol) ? ref_bg(s.bg, 1'b1, bank, row, col) : '0;
      pe.addr = pack_addr(bank, row, col);
      pe.data = ref_bg(s.bg, s.pol, bank, row, col);
      pe.wmask = BYTE_WRITE ? (width_mask & byte_bits(tb_byte_mask)) : width_mask;
      pe.fields = '0;
      pe.fields.bank = BANK_W_MAX'(bank);
      pe.fields.row = ROW_W_MAX'(row);
      pe.fields.col = COL_W_MAX'(col);
      pe.tag = s.tag;
      pe.bg = s.bg;
      port_ring[(t+MEM_LAT)%RING] = pe;
    end
    if (s.clear) cmp_ring[(t+FLAG_LAT)%RING].clear = 1'b1;
    if (HAS_TRANSPARENT && s.tmode == TM_CHECK && mem_member) begin
      cmp_ring[(t+FLAG_LAT)%RING].check = 1'b1;
    end
    if (HAS_TRANSPARENT && (s.tmode == TM_CHECK || s.tmode == TM_CLOSE)) begin
      unmark_ring[(t+MEM_LAT)%RING] = 1'b1;
    end
  endtask

  // Idle slot with noise in every field that an idle slot leaves open
  function automatic slot_t idle_slot(input bit clear);
    slot_t s;
    logic [95:0] bits;
    bits = {$urandom, $urandom, $urandom};
    s = clear ? SLOT_IDLE : bits[$bits(slot_t)-1:0];
    s.tmode = clear ? TM_OFF : pass_tmode;
    s.kind = OP_IDLE;
    s.first = 1'b0;
    s.advance = 1'b0;
    s.clear = clear;
    return s;
  endfunction

  // Command in progress: element position (k, op j, hammer repeat h) or cycles left
  cmd_t cur;
  bit   cur_valid;
  int   cur_k;
  int   cur_j;
  int   cur_h;
  int   cur_left;
  bit   cur_first;

  // Slot of the next cycle from the command in progress; last is set on the
  // final slot of a command
  function automatic void next_slot(output slot_t s, output bit mem_member, output bit live,
                                    output int bank, output int row, output int col,
                                    output bit last);
    int reps;
    s = idle_slot(1'b0);
    mem_member = member;
    live = 1'b0;
    bank = 0;
    row = 0;
    col = 0;
    last = 1'b0;
    while (!cur_valid && cmd_q.size() != 0) begin
      cur = cmd_q.pop_front();
      cur_valid = 1'b1;
      cur_k = 0;
      cur_j = 0;
      cur_h = 0;
      cur_first = 1'b1;
      cur_left = (cur.kind == CMD_IDLE || cur.kind == CMD_RESET || cur.kind == CMD_POR) ?
          cur.count : 1;
      // an empty command ends without a slot
      if ((cur.kind == CMD_ELEMENT && cur.e.length == 0) || cur_left == 0) begin
        cur_valid = 1'b0;
        finish_command();
      end
    end
    if (!cur_valid) return;

    mem_member = cur.mem_member;
    if (cur.kind == CMD_ELEMENT) begin
      mem_member = cur.e.mem_member;
      // The slot goes out in the next cycle, so the hold of cycle cyc + 1 - ISSUE_LAT counts.
      if (obey_hold && cyc + 1 >= ISSUE_LAT && hold_ring[(cyc+1-ISSUE_LAT)%RING]) return;
      if ($urandom_range(99) < hold_pct) return;
      ref_addr(cur.e.mode, cur.e.order, cur.e.dir, cur.e.pow_bit, cur_k, live, bank, row, col);
      reps = (cur.e.ops[cur_j].kind == OP_WRITE) ? cur.e.hammer + 1 : 1;
      s = SLOT_IDLE;
      s.kind = cur.e.ops[cur_j].kind;
      s.pol = cur.e.ops[cur_j].pol;
      s.first = cur_first;
      s.advance = (cur_j == cur.e.last_op) && (cur_h == reps - 1);
      s.dir = cur.e.dir;
      s.order = cur.e.order;
      s.mode = cur.e.mode;
      s.pow_bit = 4'(cur.e.pow_bit);
      s.bg = cur.e.bg;
      s.tmode = cur.e.tmode;
      s.tag = '{pc: PC_W'(cur.e.pc), op: OP_IDX_W'(cur_j), iter: ITER_W'(cur.e.iter)};
      cur_first = 1'b0;
      cur_h++;
      if (cur_h == reps) begin
        cur_h = 0;
        cur_j++;
        if (cur_j > cur.e.last_op) begin
          cur_j = 0;
          cur_k++;
        end
      end
      last = (cur_k == cur.e.length);
    end else begin
      case (cur.kind)
        CMD_CLEAR: s = idle_slot(1'b1);
        CMD_RESET: begin
          want_rst_n = 1'b0;
          want_test_mode = 1'b0;
          pass_tmode = TM_OFF;
        end
        CMD_POR: begin
          want_rst_n = 1'b0;
          want_por_n = 1'b0;
          want_test_mode = 1'b0;
          pass_tmode = TM_OFF;
        end
        CMD_WORD: begin
          word_cmd   = cur;
          word_fixed = 1'b1;
        end
        CMD_PASS: begin
          pass_tmode = cur.tmode;
          s.tmode = cur.tmode;
        end
        CMD_TMODE_SLOT: begin
          s.tmode = cur.tmode;
        end
        CMD_FN: begin
          fn_cmd   = cur;
          fn_fixed = 1'b1;
        end
        CMD_COUNT_CLEAR: cnt_clear_now = 1'b1;
        default: ;
      endcase
      cur_left--;
      last = (cur_left == 0);
    end
  endfunction

  function automatic void finish_command();
    if (cur.kind == CMD_RESET || cur.kind == CMD_POR) begin
      want_rst_n = 1'b1;
      want_por_n = 1'b1;
      want_test_mode = cur.test_mode_after;
      fn_force = 1'b1;
    end
    pending--;
  endfunction

  initial begin : executor
    slot_t s;
    bit mem_member;
    bit live;
    int bank;
    int row;
    int col;
    bit last;
    cur_valid = 1'b0;
    forever begin
      next_slot(s, mem_member, live, bank, row, col, last);
      drive(s, mem_member, live, bank, row, col);
      if (last) begin
        cur_valid = 1'b0;
        finish_command();
      end
    end
  end

  // COMMANDS
  function automatic cmd_t command(input cmd_kind_e kind);
    /* verilator no_inline_task */
    cmd_t c;
    c.kind = kind;
    c.count = 0;
    c.mem_member = 1'b1;
    c.test_mode_after = 1'b0;
    c.fn_we = 1'b0;
    c.fn_addr = 0;
    c.fn_data = '0;
    c.tmode = TM_OFF;
    c.word_inst = INST_IDX;
    c.word = 0;
    c.lost_clear = 1'b0;
    return c;
  endfunction

  function automatic void push(input cmd_t c);
    cmd_q.push_back(c);
    pending++;
  endfunction

  function automatic void push_element(input elem_t e);
    cmd_t c;
    c   = command(CMD_ELEMENT);
    c.e = e;
    push(c);
  endfunction

  function automatic void push_idle(input int count);
    cmd_t c;
    c = command(CMD_IDLE);
    c.count = count;
    c.mem_member = member;
    push(c);
  endfunction

  function automatic void push_clear(input bit mem_member);
    cmd_t c;
    c = command(CMD_CLEAR);
    c.mem_member = mem_member;
    push(c);
  endfunction

  function automatic void push_reset(input int count, input bit test_mode_after);
    cmd_t c;
    c = command(CMD_RESET);
    c.count = count;
    c.test_mode_after = test_mode_after;
    push(c);
  endfunction

  function automatic void push_fn(input bit we, input int addr, input logic [143:0] data);
    cmd_t c;
    c = command(CMD_FN);
    c.fn_we = we;
    c.fn_addr = addr;
    c.fn_data = data;
    push(c);
  endfunction

  function automatic void push_count_clear();
    push(command(CMD_COUNT_CLEAR));
  endfunction

  function automatic void push_por(input int count);
    cmd_t c;
    c = command(CMD_POR);
    c.count = count;
    push(c);
  endfunction

  function automatic void push_word(input int inst, input int word, input bit lost_clear);
    cmd_t c;
    c = command(CMD_WORD);
    c.word_inst = inst;
    c.word = word;
    c.lost_clear = lost_clear;
    push(c);
  endfunction

  // Idle slot that switches the pass carried by later idle slots
  function automatic void push_pass(input tmode_e tmode);
    cmd_t c;
    c = command(CMD_PASS);
    c.tmode = tmode;
    push(c);
  endfunction

  // Check or close slot to the members
  function automatic void push_tmode_slot(input tmode_e tmode, input bit mem_member);
    cmd_t c;
    c = command(CMD_TMODE_SLOT);
    c.tmode = tmode;
    c.mem_member = mem_member;
    push(c);
  endfunction

  task automatic sync();
    wait (pending == 0);
  endtask

  task automatic idle_cycles(input int n);
    push_idle(n);
    sync();
  endtask

  task automatic drain();
    idle_cycles(FLAG_LAT + 4);
  endtask

  // ELEMENTS
  function automatic int own_length(input addr_mode_e mode);
    return (mode == AM_LINEAR) ? DEPTH : WORDS;
  endfunction

  function automatic op_t op(input op_kind_e kind, input bit pol);
    /* verilator no_inline_task */
    return '{kind: kind, pol: pol};
  endfunction

  function automatic elem_t element(input addr_mode_e mode, input bit order, input bit dir,
                                    input int pow_bit, input int length);
    /* verilator no_inline_task */
    elem_t e;
    e.mode = mode;
    e.order = order;
    e.dir = dir;
    e.pow_bit = pow_bit;
    e.last_op = 0;
    for (int j = 0; j < MAX_OPS; j++) e.ops[j] = op(OP_IDLE, 1'b0);
    e.hammer = 0;
    e.length = length;
    e.bg = '{pattern: PAT_SOLID, walk: '0, lfsr: '0};
    e.mem_member = 1'b1;
    e.pc = $urandom_range(63);
    e.iter = $urandom_range(255);
    e.tmode = TM_OFF;
    return e;
  endfunction

  function automatic elem_t with_ops(input elem_t base, input op_t op0,
                                     input op_t op1 = '{kind: OP_IDLE, pol: 1'b0},
                                     input int last_op = 0);
    /* verilator no_inline_task */
    elem_t e;
    e = base;
    e.ops[0] = op0;
    e.ops[1] = op1;
    e.last_op = last_op;
    return e;
  endfunction

  // Write, then read and write the inverse, then optionally read back
  function automatic void push_march3(input addr_mode_e mode, input bit order, input bit dir,
                                      input int pow_bit, input int length, input bg_t bg,
                                      input bit pol, input bit third);
    elem_t e;
    e = element(mode, order, dir, pow_bit, length);
    e.bg = bg;
    push_element(with_ops(e, op(OP_WRITE, pol)));
    e.dir = !dir;
    push_element(with_ops(e, op(OP_READ, pol), op(OP_WRITE, !pol), 1));
    if (third) begin
      e.dir   = dir;
      e.order = !order;
      push_element(with_ops(e, op(OP_READ, !pol)));
    end
  endfunction

  function automatic void push_march_c(input int length);
    elem_t e;
    e = element(AM_LINEAR, 1'b0, 1'b0, 0, length);
    push_element(with_ops(e, op(OP_WRITE, 1'b0)));
    push_element(with_ops(e, op(OP_READ, 1'b0), op(OP_WRITE, 1'b1), 1));
    push_element(with_ops(e, op(OP_READ, 1'b1), op(OP_WRITE, 1'b0), 1));
    e.dir = 1'b1;
    push_element(with_ops(e, op(OP_READ, 1'b0), op(OP_WRITE, 1'b1), 1));
    push_element(with_ops(e, op(OP_READ, 1'b1), op(OP_WRITE, 1'b0), 1));
    e.dir = 1'b0;
    push_element(with_ops(e, op(OP_READ, 1'b0)));
  endfunction

  function automatic bg_t random_bg();
    /* verilator no_inline_task */
    bg_t bg;
    bg.pattern = pattern_e'($urandom_range(7));
    bg.walk = WALK_W'($urandom_range(WIDTH + 2));
    bg.lfsr = $urandom;
    return bg;
  endfunction

  function automatic bg_t solid_bg();
    /* verilator no_inline_task */
    return '{pattern: PAT_SOLID, walk: '0, lfsr: '0};
  endfunction

  function automatic int random_word();
    return
        pack_addr($urandom_range(BANKS - 1), $urandom_range(ROWS - 1), $urandom_range(COLMUX - 1));
  endfunction

  // TRANSPARENT PROGRAMS
  // A program is a list of elements in its own terms. The prediction pass
  // keeps only the compare reads, and the test pass puts G idle slots in front
  // of a write that follows a read.
  elem_t prog_q[$];
  logic [143:0] snap[WORDS];

  function automatic elem_t pass_element(input elem_t src, input tmode_e tmode);
    /* verilator no_inline_task */
    elem_t e;
    int n;
    bit after_read;
    e = src;
    e.tmode = tmode;
    n = 0;
    after_read = 1'b0;
    for (int j = 0; j < MAX_OPS; j++) e.ops[j] = op(OP_IDLE, 1'b0);
    for (int j = 0; j <= src.last_op; j++) begin
      if (tmode == TM_PREDICT) begin
        if (src.ops[j].kind == OP_READ) e.ops[n++] = src.ops[j];
      end else begin
        if (src.ops[j].kind == OP_WRITE && after_read) begin
          for (int g = 0; g < GAP; g++) e.ops[n++] = op(OP_IDLE, 1'b0);
        end
        e.ops[n++] = src.ops[j];
        if (src.ops[j].kind != OP_IDLE) after_read = (src.ops[j].kind != OP_WRITE);
      end
    end
    if (n > MAX_OPS) $fatal(1, "transparent element of %0d operations", n);
    e.last_op = n - 1;
    if (tmode == TM_PREDICT) e.hammer = 0;
    if (n == 0) e.length = 0;
    return e;
  endfunction

  // Transparent March C-: up (r c, w ~c), up (r ~c, w c), down (r c, w ~c),
  // down (r ~c, w c), up (r c)
  function automatic void trans_march_c(input int length, input bg_t bg);
    elem_t e;
    prog_q = {};
    e = element(AM_LINEAR, 1'b0, 1'b0, 0, length);
    e.bg = bg;
    prog_q.push_back(with_ops(e, op(OP_READ, 1'b0), op(OP_WRITE, 1'b1), 1));
    prog_q.push_back(with_ops(e, op(OP_READ, 1'b1), op(OP_WRITE, 1'b0), 1));
    e.dir = 1'b1;
    prog_q.push_back(with_ops(e, op(OP_READ, 1'b0), op(OP_WRITE, 1'b1), 1));
    prog_q.push_back(with_ops(e, op(OP_READ, 1'b1), op(OP_WRITE, 1'b0), 1));
    e.dir = 1'b0;
    prog_q.push_back(with_ops(e, op(OP_READ, 1'b0)));
  endfunction

  function automatic void push_predict();
    push_pass(TM_PREDICT);
    foreach (prog_q[i]) push_element(pass_element(prog_q[i], TM_PREDICT));
  endfunction

  function automatic void push_test(input tmode_e finish);
    push_pass(TM_TEST);
    foreach (prog_q[i]) push_element(pass_element(prog_q[i], TM_TEST));
    if (finish != TM_OFF) push_tmode_slot(finish, 1'b1);
    push_pass(TM_OFF);
  endfunction

  function automatic void take_snapshot();
    for (int a = 0; a < WORDS; a++) snap[a] = u_mem.mem[a] & width_mask;
  endfunction

  function automatic bit memory_restored();
    for (int a = 0; a < WORDS; a++) if ((u_mem.mem[a] & width_mask) !== snap[a]) return 1'b0;
    return 1'b1;
  endfunction

  // Prediction signature of the program, folded from the start content
  // without the cycle model
  function automatic logic [31:0] direct_signature(input int lane);
    logic [31:0] m;
    logic [143:0] d;
    bit live;
    int bank;
    int row;
    int col;
    m = 32'hFFFF_FFFF;
    foreach (prog_q[i]) begin
      for (int k = 0; k < prog_q[i].length; k++) begin
        ref_addr(prog_q[i].mode, prog_q[i].order, prog_q[i].dir, prog_q[i].pow_bit, k, live, bank,
                 row, col);
        if (!live) continue;
        for (int j = 0; j <= prog_q[i].last_op; j++) begin
          if (prog_q[i].ops[j].kind != OP_READ) continue;
          d = snap[pack_addr(bank, row, col)];
          if (prog_q[i].ops[j].pol) d = d ^ ref_bg(prog_q[i].bg, 1'b1, bank, row, col);
          d = d & width_mask & byte_bits(tb_byte_mask);
          m = misr(m, d[32*lane+:32]);
        end
      end
    end
    return m;
  endfunction

  task automatic read_words();
    for (int w = 0; w < 16; w++) push_word(INST_IDX, w, 1'b0);
    push_idle(4);
    sync();
  endtask

  task automatic enter_transparent();
    drain();
    transparent = 1'b1;
    enter_test_mode();
  endtask

  task automatic leave_transparent();
    drain();
    want_test_mode = 1'b0;
    idle_cycles(3);
    transparent = 1'b0;
  endtask

  function automatic int visited_word(input int length);
    bit live;
    int bank;
    int row;
    int col;
    ref_addr(AM_LINEAR, 1'b0, 1'b0, 0, $urandom_range(length - 1), live, bank, row, col);
    return pack_addr(bank, row, col);
  endfunction

  // CASE BOOKKEEPING
  string case_name;

  int case_start;

  task automatic begin_case(input string name);
    sync();
    case_name = name;
    case_errors = errors;
    case_start = cyc;
    flags_seen = 0;
    checks_failed = 0;
    trans_writes = 0;
    test_accesses = 0;
    fifo_pushes = 0;
    fifo_pops = 0;
    fifo_peak = fifo_exp.size();
    holds_seen = 0;
    records_seen = 0;
  endtask

  // The directed check is evaluated by the caller after a drain
  task automatic end_case(input bit extra_ok = 1'b1);
    drain();
    if (errors == case_errors && extra_ok) begin
      passed++;
      $display("PASS %s", case_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d mismatches, directed check %s)", case_name, errors - case_errors,
               extra_ok ? "passed" : "failed");
    end
  endtask

  task automatic enter_test_mode();
    want_test_mode = 1'b1;
    idle_cycles(2);
    push_clear(1'b1);
  endtask

  task automatic set_byte_mask(input logic [17:0] mask);
    drain();
    tb_byte_mask = mask;
    byte_mask = mask;
    idle_cycles(2);
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (case_name != "" && cyc - case_start > CASE_CYCLES) begin
      $display("WATCHDOG %s after %0d cycles", case_name, CASE_CYCLES);
      $display("FAIL %s (watchdog)", case_name);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // TESTS
  int pow_list[$];
  bit ok_words;

  initial begin : tests
    void'($urandom(SEED + INST_IDX * 7919));
    width_mask = '0;
    for (int b = 0; b < WIDTH; b++) width_mask[b] = 1'b1;
    for (int a = 0; a < WORDS; a++) begin
      gold[a] = noise() & width_mask;
      u_mem.mem[a] = gold[a];
    end
    clear_rings();
    for (int i = 0; i < RING; i++) fn_ring[i].valid = 1'b0;
    cyc = 0;
    check_en = 1'b0;
    first_checked = 1'b0;
    exp_tm = 1'b0;
    exp_count = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    hold_pct = 0;
    pop_pct = 100;
    pop_age = 0;
    send_pct = 70;
    cnt_read_pct = 80;
    cnt_clear_now = 1'b0;
    cnt_req = '0;
    cnt_exp = '0;
    cnt_exp_own = 1'b0;
    cnt_seen = 0;
    hold_exp = 1'b0;
    rec_exp = '0;
    records_seen = 0;
    holds_seen = 0;
    obey_hold = 1'b1;
    fifo_pop = 1'b0;
    pop_send = 1'b0;
    fifo_pushes = 0;
    fifo_pops = 0;
    fifo_peak = 0;
    case_start = 0;
    case_name = "";
    pending = 0;
    tm_prev = 1'b0;
    tb_byte_mask = '1;
    byte_mask = '1;
    test_mode = 1'b0;
    want_test_mode = 1'b0;
    fn_force = 1'b0;
    fn_fixed = 1'b0;
    fn_directed = 1'b0;
    fn_ce = 1'b0;
    fn_we = 1'b0;
    fn_addr = '0;
    fn_wdata = '0;
    fn_wmask = '0;
    member = 1'b0;
    slot = SLOT_IDLE;
    rst_n = 1'b0;
    want_rst_n = 1'b0;
    por_n = 1'b0;
    want_por_n = 1'b0;
    transparent = 1'b0;
    pass_tmode = TM_OFF;
    word_fixed = 1'b0;
    ref_keep = '0;
    ref_marked = 1'b0;
    ref_lost = 1'b0;
    exp_trans = 1'b0;
    checks_failed = 0;
    trans_writes = 0;
    cnt_exp_word = 0;
    seed_signatures();
    for (int w = 0; w < 16; w++) begin
      word_seen[w] = '0;
      words_read[w] = 0;
    end
    $display(
        "instance %0d: %0d x %0d, %0d banks x %0d rows x %0d columns, read latency %0d, ecc %0d, byte write %0d",
        INST_IDX, DEPTH, WIDTH, BANKS, ROWS, COLMUX, RL, ECC, BYTE_WRITE);

    // functional path in reset, then out of reset with an access in the first cycle
    begin_case("functional port in reset");
    push_reset(100, 1'b0);
    end_case();
    begin_case("functional port after reset");
    idle_cycles(100);
    end_case();

    // address orders on this shape
    hold_pct = 5;
    enter_test_mode();
    pow_list = {};
    for (int i = 0; i < 16; i++) begin
      if (WORDS <= 2048 || i <= 1 || i == AW / 2 || i == AW - 1 || i == AW || i == 15)
        pow_list.push_back(i);
    end
    for (int order = 0; order < 2; order++) begin
      for (int dir = 0; dir < 2; dir++) begin
        bg_t bg;
        bg = '{pattern: PAT_ADDR_UNIQUE, walk: '0, lfsr: '0};
        begin_case($sformatf("linear order %0d dir %0d", order, dir));
        push_march3(AM_LINEAR, order[0], dir[0], 0, DEPTH + $urandom_range(40), bg, coin(),
                    WORDS <= 16384);
        end_case();
        begin_case($sformatf("complement order %0d dir %0d", order, dir));
        push_march3(AM_COMPLEMENT, order[0], dir[0], 0, WORDS * (coin() + 1), bg, coin(),
                    WORDS <= 16384);
        end_case();
        foreach (pow_list[i]) begin
          begin_case($sformatf("2^i order %0d dir %0d i %0d", order, dir, pow_list[i]));
          push_march3(AM_POW2, order[0], dir[0], pow_list[i], WORDS, bg, coin(), 1'b0);
          end_case();
        end
      end
    end

    // idle after own last address while the element goes on
    hold_pct = 0;
    begin
      elem_t e;
      e = with_ops(element(AM_LINEAR, 1'b0, 1'b1, 0, DEPTH + 100), op(OP_READ_NCMP, 1'b0));
      begin_case("idle after last address, linear down");
      push_element(e);
      drain();
      end_case(test_accesses == DEPTH);
      e = with_ops(element(AM_POW2, 1'b1, 1'b0, 1, 2 * WORDS), op(OP_READ_NCMP, 1'b0));
      begin_case("idle after last address, 2^1 row fast up");
      push_element(e);
      drain();
      end_case(test_accesses == DEPTH);
    end

    // non-member slots leave the memory and the counters alone
    begin
      elem_t e;
      e = with_ops(element(AM_LINEAR, 1'b0, 1'b0, 0, DEPTH), op(OP_WRITE, 1'b1));
      e.mem_member = 1'b0;
      begin_case("non-member element");
      push_clear(1'b0);
      push_element(e);
      drain();
      end_case(test_accesses == 0);
    end

    // every background through this instance's scramble tables
    hold_pct = 3;
    for (int p = 0; p < NUM_PATTERNS; p++) begin
      int variants;
      variants = (p == int'(PAT_WALK_ONES) || p == int'(PAT_WALK_ZEROS)) ? 4 : (p == int'(PAT_LFSR) ? 2 : 1);
      for (int v = 0; v < variants; v++) begin
        bg_t bg;
        bg.pattern = pattern_e'(p);
        case (v)
          0: bg.walk = '0;
          1: bg.walk = WALK_W'(WIDTH - 1);
          2: bg.walk = WALK_W'($urandom_range(WIDTH - 1));
          default: bg.walk = WALK_W'(WIDTH + $urandom_range(255 - WIDTH));
        endcase
        bg.lfsr = $urandom;
        begin_case($sformatf("background %s walk %0d", bg.pattern.name(), bg.walk));
        // Large shapes run the three elements upward over the first 4096 words
        if (DEPTH > 8192) begin
          elem_t e;
          e = element(AM_LINEAR, 1'b0, 1'b0, 0, 4096);
          e.bg = bg;
          push_element(with_ops(e, op(OP_WRITE, 1'b0)));
          push_element(with_ops(e, op(OP_READ, 1'b0), op(OP_WRITE, 1'b1), 1));
          push_element(with_ops(e, op(OP_READ, 1'b1)));
        end else begin
          push_march3(AM_LINEAR, 1'b0, 1'b0, 0, DEPTH, bg, coin(), 1'b1);
        end
        drain();
        end_case(flags_seen == 0);
      end
    end

    // byte masks, with one fault in an active byte and one in a masked byte
    for (int m = 0; m < 3; m++) begin
      logic [17:0] mask;
      int active;
      int inactive;
      int addr;
      mask = (m == 0) ? 18'h2AAAA : 18'($urandom);
      if (m == 2) mask = '0;
      active   = -1;
      inactive = -1;
      for (int j = 0; j < (WIDTH + 7) / 8; j++) begin
        if (mask[j] && active < 0) active = j;
        if (!mask[j] && inactive < 0) inactive = j;
      end
      set_byte_mask(mask);
      addr = random_word();
      if (active >= 0) u_mem.add_stuck(addr, active * 8 + ((WIDTH - active * 8 > 3) ? 3 : 0), 1'b1);
      if (inactive >= 0) u_mem.add_stuck(addr, inactive * 8, 1'b1);
      begin_case($sformatf("byte mask %05h", mask));
      push_clear(1'b1);
      push_march3(AM_LINEAR, 1'b0, 1'b0, 0, DEPTH, solid_bg(), 1'b0, 1'b1);
      drain();
      end_case((active >= 0) ? (flags_seen > 0) : (flags_seen == 0));
      u_mem.clear_faults();
    end
    set_byte_mask('1);

    // ECC hides a single-bit fault in functional mode, the bypass shows it in test
    if (ECC) begin
      int addr;
      int bit_idx;
      logic [143:0] word;
      elem_t e;
      addr = random_word();
      bit_idx = $urandom_range(WIDTH - 1);
      word = noise() & width_mask;
      word[bit_idx] = 1'b1;
      u_mem.add_stuck(addr, bit_idx, 1'b0);
      drain();
      want_test_mode = 1'b0;
      idle_cycles(3);
      begin_case("ecc corrects in functional mode");
      push_fn(1'b1, addr, word);
      push_fn(1'b0, addr, '0);
      drain();
      end_case(fn_seen == word);
      enter_test_mode();
      begin_case("ecc bypass exposes the fault in test mode");
      e = element(AM_LINEAR, 1'b0, 1'b0, 0, DEPTH);
      push_element(with_ops(e, op(OP_WRITE, 1'b1)));
      push_element(with_ops(e, op(OP_READ, 1'b1)));
      drain();
      end_case(
          flags_seen == 1 && last_flag_addr == addr && last_flag_bits == (144'(1) << bit_idx)
               && cnt_seen == 1);
      u_mem.clear_faults();
    end

    // March C- against random stuck-at faults, with hold gaps
    hold_pct = 10;
    for (int f = 0; f < 3; f++) u_mem.add_stuck(random_word(), $urandom_range(WIDTH - 1), coin());
    begin_case("march c- with stuck-at faults");
    push_clear(1'b1);
    push_march_c(DEPTH);
    drain();
    end_case(flags_seen > 0);
    u_mem.clear_faults();

    // hammer writes, idle and non-comparing operations inside an element
    hold_pct = 5;
    for (int r = 0; r < 4; r++) begin
      elem_t e;
      e = element(addr_mode_e'($urandom_range(2)), coin(), coin(), $urandom_range(15), 0);
      e.length = own_length(e.mode) + ((r == 0) ? 0 : $urandom_range(20));
      if (DEPTH > 8192) e.length = 3000;
      e.bg = random_bg();
      e.hammer = $urandom_range(3);
      e.last_op = 4;
      e.ops[0] = op(OP_WRITE, 1'b1);
      e.ops[1] = op(OP_READ, 1'b1);
      e.ops[2] = op(OP_IDLE, 1'b0);
      e.ops[3] = op(OP_READ_NCMP, 1'b0);
      e.ops[4] = op(OP_READ, 1'b1);
      begin_case($sformatf("hammer %0d with idle and no-compare ops, %s", e.hammer, e.mode.name()));
      push_element(e);
      drain();
      end_case(flags_seen == 0);
    end

    // saturating fail counter and clear from a non-member slot
    hold_pct = 0;
    begin
      elem_t e;
      int reads;
      int count_full;
      int count_cleared;
      begin_case("fail counter saturates and clears");
      pop_pct = 70;
      e = element(AM_LINEAR, 1'b0, 1'b0, 0, DEPTH);
      push_element(with_ops(e, op(OP_WRITE, 1'b0)));
      drain();
      // Every read from here on returns the inverse of the stored word
      u_mem.set_garbage(1'b1);
      push_clear(1'b0);
      e = with_ops(e, op(OP_READ, 1'b0));
      reads = 0;
      while (reads < 65536 + 8) begin
        push_element(e);
        reads += DEPTH;
      end
      drain();
      pop_pct = 100;
      idle_cycles(FIFO_DEPTH + 8);
      count_full = cnt_seen;
      push_clear(1'b0);
      drain();
      idle_cycles(8);
      count_cleared = cnt_seen;
      u_mem.set_garbage(1'b0);
      end_case(
          count_full == 65535 && count_cleared == 0 && flags_seen >= 65536 &&
               (!HAS_DIAG || (fifo_pushes == flags_seen && fifo_pops == fifo_pushes)));
    end

    // fail FIFO: inverted read data makes every compare read fail
    if (HAS_DIAG) begin
      elem_t e;
      int length;
      int burst;
      bit full_seen;
      int slots_taken;
      length = (DEPTH < 1024) ? DEPTH : 1024;
      burst = (DEPTH < 64) ? DEPTH : 64;
      e = element(AM_LINEAR, 1'b0, 1'b0, 0, length);
      push_element(with_ops(e, op(OP_WRITE, 1'b0)));
      drain();
      u_mem.set_garbage(1'b1);

      begin_case("fail fifo fills to its depth under hold, no pops");
      hold_pct = 0;
      pop_pct  = 0;
      push_element(with_ops(element(AM_LINEAR, 1'b0, 1'b0, 0, burst), op(OP_READ, 1'b0)));
      repeat (4 * HOLD_WINDOW + 20) @(posedge clk);
      full_seen = (fifo_exp.size() == FIFO_DEPTH) && (hold_req === 1'b1);
      pop_pct   = 100;
      drain();
      end_case(
          full_seen && fifo_peak == FIFO_DEPTH && fifo_pushes == burst &&
               fifo_pops == burst && fifo_exp.size() == 0);

      // The collector pops every entry POP_LAT cycles after its push, so a
      // wrapper that fails on every read drains at one record per cycle.
      begin_case("fail on every read drains at full rate, hold never raised");
      pop_age = POP_LAT;
      hold_pct = 0;
      send_pct = 100;
      e = element(AM_LINEAR, 1'b0, 1'b0, 0, length);
      push_element(with_ops(e, op(OP_READ, 1'b0)));
      sync();
      slots_taken = cyc - case_start;
      drain();
      idle_cycles(POP_LAT + 2);
      pop_age  = 0;
      send_pct = 70;
      end_case(
          holds_seen == 0 && fifo_pushes == length && fifo_pops == length &&
               records_seen == length && fifo_peak <= POP_LAT + 1 && slots_taken <= length + 2);

      // Count mode discards entries without a record
      begin_case("pop without send discards, pop with send returns the record");
      pop_pct = 60;
      send_pct = 0;
      e = element(AM_LINEAR, 1'b0, 1'b0, 0, burst);
      push_element(with_ops(e, op(OP_READ, 1'b0)));
      drain();
      pop_pct = 100;
      drain();
      full_seen = (records_seen == 0) && (fifo_pops == burst);
      send_pct  = 100;
      push_element(with_ops(e, op(OP_READ, 1'b0)));
      drain();
      send_pct = 70;
      end_case(full_seen && records_seen == burst && fifo_pops == 2 * burst);

      // FAIL_COUNT read and clear
      begin_case("count read and clear");
      cnt_read_pct = 100;
      push_count_clear();
      drain();
      full_seen = (cnt_seen == 0);
      push_element(with_ops(e, op(OP_READ, 1'b0)));
      drain();
      idle_cycles(8);
      full_seen = full_seen && (cnt_seen == burst);
      push_count_clear();
      drain();
      full_seen = full_seen && (cnt_seen == 0);
      cnt_read_pct = 80;
      end_case(full_seen);

      begin_case("fail fifo pop order with random pops and holds");
      hold_pct = 5;
      pop_pct = 35;
      e = element(AM_LINEAR, 1'b0, 1'b0, 0, length);
      e.bg = random_bg();
      push_element(with_ops(e, op(OP_READ, 1'b0), op(OP_WRITE, 1'b1), 1));
      push_element(with_ops(e, op(OP_READ, 1'b1), op(OP_IDLE, 1'b0), 1));
      drain();
      pop_pct = 100;
      drain();
      end_case(
          fifo_pushes == flags_seen && fifo_pops == fifo_pushes && fifo_exp.size() == 0 &&
               fifo_peak <= FIFO_DEPTH && fifo_pushes >= length);

      // Without issue hold the FIFO takes exactly its depth, and a reset empties it
      begin_case("fail fifo holds its depth, then reset clears it");
      hold_pct = 0;
      push_element(with_ops(element(AM_LINEAR, 1'b0, 1'b0, 0, FIFO_DEPTH), op(OP_WRITE, 1'b1)));
      drain();
      pop_pct   = 0;
      obey_hold = 1'b0;
      push_element(with_ops(element(AM_LINEAR, 1'b0, 1'b0, 0, FIFO_DEPTH), op(OP_READ, 1'b1)));
      drain();
      full_seen = (fifo_exp.size() == FIFO_DEPTH) && (hold_req === 1'b1);
      push_reset(3, 1'b1);
      sync();
      full_seen = full_seen && (fifo_exp.size() == 0) && (hold_req === 1'b0);
      obey_hold = 1'b1;
      pop_pct   = 100;
      push_element(with_ops(element(AM_LINEAR, 1'b0, 1'b0, 0, 8), op(OP_READ, 1'b1)));
      drain();
      end_case(
          full_seen && fifo_pushes == FIFO_DEPTH + 8 && fifo_pops == 8 && fifo_exp.size() == 0);
      u_mem.set_garbage(1'b0);
    end

    // reset in mid-element, then a slot or a functional access in the first cycle after it
    hold_pct = 2;
    for (int r = 0; r < 4; r++) begin
      elem_t e;
      begin_case(
          r[0] ? "reset in mid-element, functional access first" :
                        "reset in mid-element, test slot first");
      push_clear(1'b1);
      e = element(AM_LINEAR, coin(), coin(), 0,
                  1 + $urandom_range((DEPTH > 200) ? 200 : DEPTH - 1));
      push_element(with_ops(e, op(OP_WRITE, 1'b0), op(OP_READ, 1'b0), 1));
      push_reset(1 + $urandom_range(2), !r[0]);
      if (r[0]) begin
        push_idle(3);
        sync();
        want_test_mode = 1'b1;
        idle_cycles(2);
      end
      e = element(AM_COMPLEMENT, coin(), coin(), 0, WORDS);
      push_element(with_ops(e, op(OP_WRITE, 1'b1), op(OP_READ, 1'b1), 1));
      drain();
      end_case(flags_seen == 0);
    end

    // random elements over the memory as the earlier cases left it
    hold_pct = 5;
    pop_pct  = 50;
    for (int r = 0; r < ((WORDS <= 4096) ? 12 : 3); r++) begin
      elem_t e;
      e = element(addr_mode_e'($urandom_range(2)), coin(), coin(), $urandom_range(15), 0);
      e.length = own_length(e.mode) * (($urandom_range(3) == 0) ? 2 : 1);
      if (DEPTH > 8192) e.length = 4096;
      e.bg = random_bg();
      e.mem_member = ($urandom_range(5) != 0);
      e.hammer = int'(coin());
      e.last_op = $urandom_range(MAX_OPS - 1);
      for (int j = 0; j <= e.last_op; j++) e.ops[j] = op(op_kind_e'($urandom_range(3)), coin());
      if (coin()) u_mem.add_stuck(random_word(), $urandom_range(WIDTH - 1), coin());
      set_byte_mask(($urandom_range(2) == 0) ? 18'($urandom) : '1);
      begin_case($sformatf("random element %0d, %s, %0d ops", r, e.mode.name(), e.last_op + 1));
      push_clear(coin());
      push_element(e);
      end_case();
      u_mem.clear_faults();
    end

    // TRANSPARENT RUNS
    hold_pct = 3;
    pop_pct  = 100;
    set_byte_mask('1);
    if (HAS_TRANSPARENT) begin
      int length;
      int addr;
      int flip_bit;
      bit ok;
      length = (DEPTH > 8192) ? 4096 : DEPTH;

      // a pair of elements writing pol 1 and then pol 0 restores every word
      enter_transparent();
      for (int p = 0; p < NUM_PATTERNS; p++) begin
        bg_t bg;
        elem_t e;
        bg = random_bg();
        bg.pattern = pattern_e'(p);
        e = element(AM_LINEAR, 1'b0, 1'b0, 0, length);
        e.bg = bg;
        e.hammer = int'(p == 3);
        prog_q = {with_ops(e, op(OP_READ, 1'b0), op(OP_WRITE, 1'b1), 1)};
        // Going down, a shortened element would visit other words
        e.dir = (length == DEPTH);
        prog_q.push_back(with_ops(e, op(OP_READ_NCMP, 1'b1), op(OP_WRITE, 1'b0), 1));
        take_snapshot();
        begin_case($sformatf("transparent pair restores every word, %s walk %0d",
                             bg.pattern.name(), bg.walk));
        push_test(TM_CLOSE);
        drain();
        end_case(memory_restored() && trans_writes == 2 * length * (1 + int'(p == 3)) &&
                 flags_seen == 0 && fifo_pushes == 0);
      end

      // fault-free March C-, both passes and the check, then every word
      for (int r = 0; r < 2; r++) begin
        logic [31:0] direct[LANES];
        trans_march_c(length, (r == 0) ? solid_bg() : random_bg());
        take_snapshot();
        for (int k = 0; k < LANES; k++) direct[k] = direct_signature(k);
        begin_case($sformatf("transparent march c-, %s, signatures match",
                             prog_q[0].bg.pattern.name()));
        push_clear(1'b1);
        push_predict();
        push_test(TM_CHECK);
        drain();
        read_words();
        ok = memory_restored() && flags_seen == 0 && checks_failed == 0 && fifo_pushes == 0 &&
            word_seen[14] == 0 && word_seen[15] == 0;
        for (int k = 0; k < 8; k++) begin
          if (k < LANES) ok = ok && word_seen[k] == direct[k] && word_seen[8+k] == direct[k];
          else ok = ok && word_seen[k] == 0 && word_seen[8+k] == 0;
        end
        end_case(ok);
      end

      // a bit that changes between the passes fails the check once
      begin
        trans_march_c(length, random_bg());
        begin_case("transparent bit flipped between passes fails the check");
        push_clear(1'b1);
        push_predict();
        drain();
        addr = visited_word(length);
        flip_bit = $urandom_range(WIDTH - 1);
        u_mem.mem[addr][flip_bit] = !u_mem.mem[addr][flip_bit];
        gold[addr] = u_mem.mem[addr];
        take_snapshot();
        push_test(TM_CHECK);
        drain();
        push_tmode_slot(TM_CHECK, 1'b0);
        drain();
        read_words();
        end_case(memory_restored() && flags_seen == 1 && checks_failed == 1 &&
                 fifo_pushes == 0 && word_seen[14] == 1);
      end

      // a stuck-at cell, which ECC corrects
      begin
        logic [17:0] mask;
        int active;
        int inactive;
        mask = 18'($urandom) | 18'h1;
        if (WIDTH > 8) mask[1] = 1'b0;
        active = 0;
        inactive = (WIDTH > 8) ? 1 : -1;
        for (int c = 0; c < 2; c++) begin
          int byte_idx;
          int span;
          if (c == 1 && inactive < 0) continue;
          set_byte_mask((c == 0) ? '1 : mask);
          // Only a solid background inverts every bit of the word
          trans_march_c(length, solid_bg());
          addr = visited_word(length);
          byte_idx = (c == 0) ? active : inactive;
          span = (WIDTH - byte_idx * 8 < 8) ? WIDTH - byte_idx * 8 : 8;
          u_mem.add_stuck(addr, byte_idx * 8 + $urandom_range(span - 1), coin());
          begin_case((c == 0) ? "transparent stuck-at cell and the check" :
                                "transparent stuck-at cell outside the byte mask");
          push_clear(1'b1);
          push_predict();
          push_test(TM_CHECK);
          drain();
          read_words();
          end_case(flags_seen == ((c == 0 && !ECC) ? 1 : 0) && fifo_pushes == 0 &&
                   word_seen[14] == flags_seen);
          u_mem.clear_faults();
          // The stuck cell may have left its value behind
          for (int a = 0; a < WORDS; a++) gold[a] = u_mem.mem[a];
        end
        set_byte_mask('1);
      end

      // garbage on every read: nothing reaches the compare, the check fails once
      begin
        trans_march_c(length, solid_bg());
        begin_case("transparent run on a memory that returns garbage");
        u_mem.set_garbage(1'b1);
        push_clear(1'b1);
        push_predict();
        push_test(TM_CHECK);
        drain();
        u_mem.set_garbage(1'b0);
        read_words();
        end_case(flags_seen == 1 && fifo_pushes == 0 && word_seen[14] == 1);
      end

      begin_case("word reads of every index and of another instance");
      cnt_read_pct = 0;
      idle_cycles(2);
      for (int w = 0; w < 16; w++) words_read[w] = 0;
      read_words();
      for (int w = 0; w < 16; w++) push_word((INST_IDX + 1) % 32, w, 1'b0);
      drain();
      ok = 1'b1;
      for (int w = 0; w < 16; w++) ok = ok && words_read[w] == 1;
      cnt_read_pct = 80;
      end_case(ok);

      // content lost: a core reset while marked sets it, and only that
      trans_march_c(length, solid_bg());
      // Held cycles reach the wrappers as idle slots outside any pass
      begin_case("content lost set by a core reset in the test pass");
      push_clear(1'b1);
      push_predict();
      push_pass(TM_TEST);
      push_element(pass_element(prog_q[0], TM_TEST));
      push_pass(TM_OFF);
      push_idle(3);
      push_reset(3, 1'b1);
      sync();
      transparent = 1'b0;
      read_words();
      end_case(word_seen[15] == 1 && ref_lost);

      begin_case("content lost kept through a core reset");
      push_reset(3, 1'b0);
      push_idle(2);
      read_words();
      end_case(word_seen[15] == 1);

      begin_case("content lost kept by other word writes");
      push_word((INST_IDX + 1) % 32, 15, 1'b1);
      push_word(INST_IDX, 14, 1'b1);
      read_words();
      end_case(word_seen[15] == 1);

      begin_case("content lost cleared by a word write");
      push_word(INST_IDX, 15, 1'b1);
      read_words();
      end_case(word_seen[15] == 0);

      enter_transparent();
      begin_case("content lost unchanged by a core reset in the prediction pass");
      for (int a = 0; a < WORDS; a++) gold[a] = u_mem.mem[a];
      push_clear(1'b1);
      push_predict();
      push_reset(2, 1'b1);
      read_words();
      end_case(word_seen[15] == 0);

      begin_case("content lost unchanged by a core reset after the check");
      push_clear(1'b1);
      push_predict();
      push_test(TM_CHECK);
      drain();
      push_reset(2, 1'b1);
      read_words();
      end_case(word_seen[15] == 0 && flags_seen == 0);

      begin_case("content lost cleared by the power-on reset");
      push_clear(1'b1);
      push_predict();
      push_pass(TM_TEST);
      push_element(pass_element(prog_q[0], TM_TEST));
      push_reset(2, 1'b1);
      read_words();
      ok = (word_seen[15] == 1);
      push_por(3);
      push_idle(2);
      read_words();
      end_case(ok && word_seen[15] == 0);
      leave_transparent();
    end else begin
      begin_case("words of transparent runs read 0 without the option");
      enter_test_mode();
      read_words();
      ok_words = 1'b1;
      for (int w = 0; w < 14; w++) ok_words = ok_words && word_seen[w] == 0;
      end_case(ok_words && word_seen[15] == 0);
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
