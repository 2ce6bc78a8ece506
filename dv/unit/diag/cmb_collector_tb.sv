// Unit testbench of the fail collector with cycle models of the wrappers, trees and sequencer.
module cmb_collector_tb
  import cmb_pkg::*;
#(
    parameter int unsigned SEED = 1
);

  localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned FABRIC_LAT = fabric_levels(NUM_INST);
  localparam int unsigned PUSH_LAT = FABRIC_LAT + WRAP_FLAG_LAT;  // root slot to wrapper FIFO push
  localparam int unsigned ARRIVE_LAT = PUSH_LAT + RETURN_LAT;  // root slot to fail vector
  localparam int unsigned DEPTH = fail_fifo_depth(NUM_INST);
  localparam int unsigned WINDOW = hold_window(NUM_INST);
  localparam int unsigned ACCESS_GAP = 3 + 2 * FABRIC_LAT;
  localparam int unsigned SEQ_DRAIN = ARRIVE_LAT + 1;  // sequencer drain after the last slot
  localparam int unsigned RING = 64;
  localparam int unsigned BG_W = $bits(bg_t);

  localparam int OP_READ_REG = 0;
  localparam int OP_RESUME = 1;
  localparam int OP_ABORT = 2;

  // DUT
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       pass_start = 1'b0;
  logic                       abort = 1'b0;
  logic                       resume = 1'b0;
  mode_reg_t                  mode = '0;
  slot_t                      root_slot = SLOT_IDLE;
  logic        [NUM_INST-1:0] fail_vec = '0;
  logic        [NUM_INST-1:0] pop;
  logic        [NUM_INST-1:0] pop_send;
  fail_entry_t                rec = '0;
  logic                       hold;
  logic                       idle;
  logic                       stopped;
  reg_req_t                   reg_req = '0;
  reg_rsp_t                   reg_rsp;

  always #5 clk = ~clk;

  cmb_collector u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_pass_start(pass_start),
      .i_abort     (abort),
      .i_resume    (resume),
      .i_mode      (mode),
      .i_root_slot (root_slot),
      .i_fail_vec  (fail_vec),
      .o_pop       (pop),
      .o_pop_send  (pop_send),
      .i_rec       (rec),
      .o_hold      (hold),
      .o_idle      (idle),
      .o_stopped   (stopped),
      .i_reg_req   (reg_req),
      .o_reg_rsp   (reg_rsp)
  );

  // RESULTS
  int n_pass = 0;
  int n_fail = 0;
  int errors = 0;
  string case_name = "";

  task automatic error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR %s cycle %0d: %s", case_name, cycle, text);
  endtask

  // RECORD CONTENTS
  // A wrapper entry names its slot and instance, so a record that is lost,
  // doubled or out of order never matches the expected list.
  function automatic fail_entry_t entry_of(input int seq, input int inst);
    fail_entry_t entry;
    logic [31:0] mix;
    mix = 32'(seq) * 32'h9E37_79B1 ^ 32'(inst) * 32'h85EB_CA6B;
    entry = '0;
    entry.addr.row = 16'(seq);
    entry.addr.col = 4'(seq >> 16);
    entry.addr.bank = 2'(inst);
    entry.bits[31:0] = 32'(seq + 1);
    entry.bits[36:32] = 5'(inst);
    entry.bits[143:40] = {mix, ~mix, mix ^ 32'h5A5A_A5A5, mix[7:0]};
    return entry;
  endfunction

  function automatic tag_t tag_of(input int seq);
    return tag_t'(17'(seq * 5 + 1));
  endfunction

  // SLOT AND FAIL MODEL
  int cycle = 0;
  int slot_hist[RING];  // slot in the root register, -1 none
  logic [NUM_INST-1:0] pop_hist[RING];
  logic [NUM_INST-1:0] send_hist[RING];
  fail_entry_t wrap_rec_hist[RING];  // wrapper record registers
  logic [NUM_INST-1:0] fails_of[int];
  bit read_of[int];
  bg_t bg_of[int];
  int issued_at[int];
  int wrap_q[NUM_INST][$];
  logic [NUM_INST-1:0] hold_req = '0;
  logic hold_leaf = 1'b0;
  logic root_hold = 1'b0;
  int exp_seq[$];
  int exp_inst[$];

  // run control of the sequencer model
  bit running = 0;
  int slots_left = 0;
  int drain_left = 0;
  bit run_done = 0;
  int next_seq = 0;
  int read_pct = 70;
  int fail_pct = 10;
  logic [NUM_INST-1:0] garbage = '0;  // instances failing on every read
  logic [NUM_INST-1:0] fail_mask = '1;
  bit transparent_run = 0;  // wrappers compare by signature and keep no fail
  int pop_cycles = 0;

  // log model
  int log_written = 0;  // records written to the log since the last clear
  int log_base = 0;  // records released by RESUME in this pass
  int sends = 0;
  int drops = 0;
  int recs_in_flight = 0;
  int hold_cycles = 0;
  int wrap_hold_cycles = 0;
  int stops = 0;
  bit stop_mode = 0;
  bit aborted_run = 0;
  bit seq_aborted = 0;
  bit stopped_before = 0;

  // host model
  int op_kind[$];
  logic [REG_ADDR_W-1:0] op_addr[$];
  bit op_busy = 0;
  int op_served = 0;
  int cur_kind = 0;
  logic [REG_ADDR_W-1:0] cur_addr = '0;
  reg_rsp_t exp_rsp;
  bit exp_data_known = 0;
  bit poll_en = 0;
  int reads_checked = 0;
  bit start_request = 0;  // pass start in the next cycle

  function automatic logic [REG_DATA_W-1:0] record_word(input int seq, input int inst,
                                                        input int word);
    fail_entry_t                  entry;
    logic        [REG_DATA_W-1:0] value;
    tag_t                         tag;
    entry = entry_of(seq, inst);
    tag   = tag_of(seq);
    value = '0;
    case (word)
      0: begin
        value[3:0]   = entry.addr.col;
        value[19:4]  = entry.addr.row;
        value[21:20] = entry.addr.bank;
        value[28:24] = 5'(inst);
        value[31]    = 1'b1;
      end
      1: begin
        value[16:0]  = tag;
        value[24:17] = bg_of[seq].walk;
        value[27:25] = bg_of[seq].pattern;
      end
      2: value = bg_of[seq].lfsr;
      3: value = entry.bits[31:0];
      4: value = entry.bits[63:32];
      5: value = entry.bits[95:64];
      6: value = entry.bits[127:96];
      default: value[15:0] = entry.bits[143:128];
    endcase
    return value;
  endfunction

  // Expected answer of a read performed in this cycle, before this cycle's writes
  function automatic void expect_read(input logic [REG_ADDR_W-1:0] addr);
    int record;
    int word;
    exp_rsp = '0;
    exp_data_known = 1;
    if (addr >= REG_LOG_RECORDS && addr < REG_LOG_RECORDS + 10'(LOG_RECORDS * LOG_WORDS)) begin
      record = (int'(addr) - int'(REG_LOG_RECORDS)) / int'(LOG_WORDS);
      word = (int'(addr) - int'(REG_LOG_RECORDS)) % int'(LOG_WORDS);
      exp_rsp.hit = 1'b1;
      if (record < log_written) begin
        exp_rsp.rdata = record_word(exp_seq[log_base+record], exp_inst[log_base+record], word);
      end
    end else if (addr == REG_LOG_BASE) begin
      exp_rsp.hit   = 1'b1;
      exp_rsp.rdata = REG_DATA_W'(log_written);
    end else if (addr == REG_LOG_BASE + 10'd1) begin
      exp_rsp.hit = 1'b1;
      exp_data_known = 0;
    end else if (addr == REG_LOG_BASE + 10'd2) begin
      exp_rsp.hit   = 1'b1;
      exp_rsp.rdata = REG_DATA_W'(log_base + log_written);
    end else if (addr >= REG_LOG_BASE && addr < REG_LOG_BASE + 10'h20) begin
      exp_rsp.hit = 1'b0;
    end
  endfunction

  function automatic void clear_models();
    for (int k = 0; k < RING; k++) begin
      slot_hist[k] = -1;
      pop_hist[k] = '0;
      send_hist[k] = '0;
      wrap_rec_hist[k] = '0;
    end
    for (int i = 0; i < NUM_INST; i++) wrap_q[i].delete();
    hold_req = '0;
    hold_leaf = 1'b0;
    root_hold = 1'b0;
    running = 0;
    slots_left = 0;
    drain_left = 0;
    recs_in_flight = 0;
    log_written = 0;
    op_kind.delete();
    op_addr.delete();
    op_busy = 0;
  endfunction

  // ONE CYCLE
  // Called at every rising edge: reads the DUT outputs of the cycle that ends,
  // advances every model and drives the DUT inputs of the next cycle.
  task automatic tick();
    logic        [NUM_INST-1:0] wrap_pop;
    logic        [NUM_INST-1:0] wrap_send;
    logic        [NUM_INST-1:0] hold_req_nxt;
    fail_entry_t                rec_now;
    int                         push_seq;
    int                         next_slot;
    int                         arrive_seq;
    int                         level;
    slot_t                      slot;
    bit                         clear_log;

    @(posedge clk);
    cycle++;
    if (!rst_n) return;

    // checks on the outputs of this cycle
    if (!$onehot0(pop_send)) error("more than one record sent in a cycle");
    if ((pop_send & ~pop) != '0) error("record sent without its pop");
    if (pop_send != '0 && pop_send != pop) error("record sent together with other pops");
    if (idle) begin
      // Entries whose fail vector is still in the return tree are not the collector's yet
      for (int i = 0; i < NUM_INST; i++) begin
        foreach (wrap_q[i][k]) begin
          if (issued_at[wrap_q[i][k]] + int'(ARRIVE_LAT) <= cycle) begin
            error($sformatf("idle with slot %0d pending in wrapper %0d", wrap_q[i][k], i));
          end
        end
      end
      if (fail_vec != '0) error("idle while a fail vector arrives");
      if (recs_in_flight != 0) error("idle with a record on its way");
    end
    if (hold) hold_cycles++;
    if (pop != '0) pop_cycles++;
    if (hold_req != '0) wrap_hold_cycles++;
    pop_hist[cycle%RING]  = pop;
    send_hist[cycle%RING] = pop_send;

    // host: perform, answer and next service
    if (op_busy && cycle == op_served + 2) begin
      if (cur_kind == OP_READ_REG) begin
        expect_read(cur_addr);
      end else begin
        exp_rsp = '0;
        exp_data_known = 1;
      end
      if (cur_kind == OP_RESUME && stopped) begin
        resume <= 1'b1;
        log_base += log_written;
      end
      if (cur_kind == OP_ABORT && running) begin
        abort <= 1'b1;
        aborted_run = 1;
      end
    end else begin
      resume <= 1'b0;
      abort  <= 1'b0;
    end
    if (op_busy && cycle == op_served + 3) begin
      if (reg_rsp.hit != exp_rsp.hit || reg_rsp.err != exp_rsp.err
          || (exp_data_known && reg_rsp.rdata != exp_rsp.rdata)) begin
        error($sformatf(
              "read of 0x%03h: hit %0d err %0d data %08h, expected hit %0d data %08h",
              cur_addr,
              reg_rsp.hit,
              reg_rsp.err,
              reg_rsp.rdata,
              exp_rsp.hit,
              exp_rsp.rdata
              ));
      end
      reads_checked++;
    end else if (reg_rsp != '0) begin
      error("register response outside its cycle");
    end
    reg_req <= '0;
    if (op_busy && cycle >= op_served + int'(ACCESS_GAP) - 1) op_busy = 0;
    if (!op_busy && op_kind.size() != 0) begin
      op_busy   = 1;
      op_served = cycle;
      cur_kind  = op_kind.pop_front();
      cur_addr  = op_addr.pop_front();
      reg_req.valid <= 1'b1;
      reg_req.write <= (cur_kind != OP_READ_REG);
      reg_req.addr  <= (cur_kind == OP_READ_REG) ? cur_addr : REG_CTRL;
      reg_req.wdata <= (cur_kind == OP_RESUME) ? 32'(1 << CTRL_RESUME) : 32'(1 << CTRL_ABORT);
    end else if (!op_busy && poll_en && $urandom_range(3) == 0) begin
      op_kind.push_back(OP_READ_REG);
      case ($urandom_range(
          3
      ))
        0: op_addr.push_back(REG_LOG_BASE);
        1: op_addr.push_back(REG_LOG_BASE + 10'd2);
        default: op_addr.push_back(REG_LOG_RECORDS + 10'(LOG_WORDS * (log_written % LOG_RECORDS)));
      endcase
    end

    // log writes of this cycle, then clears
    clear_log = pass_start || (resume && stopped);
    if (rec != '0) begin
      log_written++;
      recs_in_flight--;
    end
    if (clear_log) log_written = 0;
    if (stopped && !stopped_before) begin
      stops++;
      if (recs_in_flight != 0) error("stopped with a record on its way");
      for (int k = 0; k < int'(ARRIVE_LAT); k++) begin
        if (slot_hist[(cycle-k+RING)%RING] >= 0) error("stopped with a slot still in the pipeline");
      end
    end

    // wrapper FIFOs: pop, record register, hold level, push
    wrap_pop = pop_hist[(cycle-int'(FABRIC_LAT)+RING)%RING];
    wrap_send = send_hist[(cycle-int'(FABRIC_LAT)+RING)%RING];
    wrap_rec_hist[(cycle+1)%RING] = '0;
    for (int i = 0; i < NUM_INST; i++) begin
      level = wrap_q[i].size() - int'(wrap_pop[i]);
      hold_req_nxt[i] = (level >= int'(DEPTH - WINDOW));
      if (wrap_pop[i]) begin
        if (wrap_q[i].size() == 0) begin
          error($sformatf("pop of the empty FIFO of wrapper %0d", i));
        end else begin
          push_seq = wrap_q[i].pop_front();
          if (wrap_send[i]) begin
            wrap_rec_hist[(cycle+1)%RING] = wrap_rec_hist[(cycle+1)%RING] | entry_of(push_seq, i);
            sends++;
            recs_in_flight++;
          end else begin
            drops++;
          end
        end
      end
    end
    push_seq = slot_hist[(cycle-int'(PUSH_LAT)+RING)%RING];
    if (push_seq >= 0 && !transparent_run) begin
      for (int i = 0; i < NUM_INST; i++) begin
        if (fails_of[push_seq][i]) begin
          if (wrap_q[i].size() >= int'(DEPTH))
            error($sformatf("push into the full FIFO of wrapper %0d", i));
          wrap_q[i].push_back(push_seq);
        end
      end
    end

    stopped_before = stopped;

    // sequencer: issue and drain
    next_slot = -1;
    if (running && abort) begin
      seq_aborted = 1;
      if (slots_left > 0) begin
        slots_left = 0;
        drain_left = SEQ_DRAIN;
      end
    end
    if (running) begin
      if (slots_left > 0) begin
        if (!root_hold) begin
          next_slot = next_seq++;
          slots_left--;
          read_of[next_slot] = ($urandom_range(99) < read_pct);
          issued_at[next_slot] = cycle + 1;
          bg_of[next_slot] = bg_t'(BG_W'({$urandom(), $urandom()}));
          fails_of[next_slot] = '0;
          if (read_of[next_slot]) begin
            for (int i = 0; i < NUM_INST; i++) begin
              if (fail_mask[i] && (garbage[i] || $urandom_range(99) < fail_pct)) begin
                fails_of[next_slot][i] = 1'b1;
                if (!transparent_run) begin
                  exp_seq.push_back(next_slot);
                  exp_inst.push_back(i);
                end
              end
            end
          end
          if (slots_left == 0) drain_left = SEQ_DRAIN;
        end
      end else if (drain_left > 0) begin
        if (!root_hold) drain_left--;
      end else if (idle && (!root_hold || seq_aborted)) begin
        running  = 0;
        run_done = 1;
      end
    end
    slot_hist[(cycle+1)%RING] = next_slot;
    slot = SLOT_IDLE;
    if (next_slot >= 0) begin
      slot.kind = read_of[next_slot] ? OP_READ : OP_WRITE;
      slot.tag  = tag_of(next_slot);
      slot.bg   = bg_of[next_slot];
    end
    root_slot <= slot;

    // return trees and the root hold
    arrive_seq = slot_hist[(cycle+1-int'(ARRIVE_LAT)+RING)%RING];
    fail_vec <= (arrive_seq >= 0) ? fails_of[arrive_seq] : '0;
    rec_now = wrap_rec_hist[(cycle+1-int'(FABRIC_LAT)+RING)%RING];
    rec <= rec_now;
    root_hold = hold_leaf || hold;
    hold_leaf = (hold_req != '0);
    hold_req  = hold_req_nxt;
    pass_start <= start_request;
    start_request = 0;
  endtask

  // TEST STEPS
  task automatic reset_for(input int cycles, input bit read_first);
    // Inputs are driven only after the edge, away from the last cycle's own updates
    rst_n <= 1'b0;
    @(posedge clk);
    pass_start <= 1'b0;
    abort <= 1'b0;
    resume <= 1'b0;
    reg_req <= '0;
    fail_vec <= '0;
    rec <= '0;
    root_slot <= SLOT_IDLE;
    start_request = 0;
    repeat (cycles - 1) @(posedge clk);
    cycle += cycles;
    clear_models();
    rst_n <= 1'b1;
    stopped_before = 0;

    // The read leaves the register file's request register in the first cycle out of reset
    if (read_first) begin
      op_busy   = 1;
      op_served = cycle;
      cur_kind  = OP_READ_REG;
      cur_addr  = REG_LOG_BASE;
      reg_req.valid <= 1'b1;
      reg_req.write <= 1'b0;
      reg_req.addr  <= REG_LOG_BASE;
      wait_host();
    end
  endtask

  task automatic start_run(input bit stop_en, input int stop_n, input int slots);
    mode.stop_en <= stop_en;
    mode.stop_n <= 4'(stop_n - 1);
    mode.transparent <= transparent_run;
    stop_mode   = stop_en;
    aborted_run = 0;
    seq_aborted = 0;
    while (!idle || op_busy || op_kind.size() != 0) tick();
    exp_seq.delete();
    exp_inst.delete();
    fails_of.delete();
    read_of.delete();
    bg_of.delete();
    issued_at.delete();
    next_seq = 0;
    log_base = 0;
    sends = 0;
    drops = 0;
    hold_cycles = 0;
    wrap_hold_cycles = 0;
    stops = 0;
    pop_cycles = 0;
    start_request = 1;
    tick();
    log_written = 0;
    running = 1;
    run_done = 0;
    slots_left = slots;
    tick();
  endtask

  task automatic host(input int kind, input logic [REG_ADDR_W-1:0] addr);
    op_kind.push_back(kind);
    op_addr.push_back(addr);
  endtask

  task automatic wait_host();
    while (op_busy || op_kind.size() != 0) tick();
  endtask

  // Every word of every held record, then the counters
  task automatic read_log();
    int held;
    held = log_written;
    for (int r = 0; r < held; r++) begin
      for (int w = 0; w < int'(LOG_WORDS); w++)
      host(OP_READ_REG, REG_LOG_RECORDS + 10'(r * LOG_WORDS + w));
    end
    host(OP_READ_REG, REG_LOG_BASE);
    host(OP_READ_REG, REG_LOG_BASE + 10'd2);
    wait_host();
  endtask

  // Runs to the end, reads the log at every stop and resumes
  task automatic finish_run(input int limit);
    int start_cycle;
    start_cycle = cycle;
    while (!run_done && cycle - start_cycle < limit) begin
      if (stopped && !op_busy && op_kind.size() == 0) begin
        poll_en = 0;
        wait_host();
        if (log_written != int'(mode.stop_n) + 1)
          error($sformatf("stopped at %0d records", log_written));
        read_log();
        host(OP_RESUME, '0);
        wait_host();
      end
      tick();
    end
    poll_en = 0;
    wait_host();
    if (!run_done) error("run did not end");
    if (stopped) error("stopped at the end of the run");
  endtask

  task automatic check_end(input bit expect_all);
    int total;
    total = exp_seq.size();
    read_log();
    if (expect_all) begin
      if (stop_mode) begin
        if (log_base + log_written != total)
          error($sformatf("%0d of %0d fails logged", log_base + log_written, total));
        if (drops != 0) error("fails counted in stop mode");
      end else begin
        if (log_written != ((total < 16) ? total : 16))
          error($sformatf("%0d records for %0d fails", log_written, total));
        if (drops != total - log_written)
          error($sformatf("%0d fails counted, expected %0d", drops, total - log_written));
        if (int'(u_dut.overflow_r) != drops) error("LOG_OVERFLOW differs from the fails counted");
      end
    end
    if (sends != log_base + log_written) error("records sent and written differ");
    for (int i = 0; i < NUM_INST; i++) begin
      if (wrap_q[i].size() != 0)
        error($sformatf("wrapper %0d keeps %0d entries", i, wrap_q[i].size()));
    end
  endtask

  // A whole run at the given read and fail rates, polled or not, with its log checked
  task automatic full_run(input int read, input int fail, input bit stop_en, input int stop_n,
                          input int slots, input bit poll);
    read_pct = read;
    fail_pct = fail;
    start_run(stop_en, stop_n, slots);
    if (poll) poll_en = 1;
    finish_run(500000);
    check_end(1);
  endtask

  task automatic abort_to_end();
    host(OP_ABORT, '0);
    wait_host();
    while (!run_done) tick();
    check_end(0);
  endtask

  task automatic end_case();
    if (errors == 0) begin
      n_pass++;
      $display("PASS %s (%0d fails, %0d stops, %0d reads, hold %0d cycles)", case_name,
               exp_seq.size(), stops, reads_checked, hold_cycles);
    end else begin
      n_fail++;
      $display("FAIL %s (%0d errors)", case_name, errors);
    end
    errors = 0;
    reads_checked = 0;
  endtask

  // CASES
  initial begin
    int seed;
    int read;
    int fail;
    seed = SEED;
    void'($urandom(seed));
    clear_models();

    // A read in the first cycle after reset
    case_name = "read_after_reset";
    reset_for(4, 1);
    if (reads_checked != 1) error("read in the first cycle after reset not answered");
    host(OP_READ_REG, REG_LOG_RECORDS);
    wait_host();
    end_case();

    case_name = "count_random";
    garbage   = '0;
    full_run(70, 6, 0, 16, 600, 1);
    end_case();

    // One memory failing every read drains at full rate and never holds
    case_name = "count_garbage";
    garbage = '0;
    garbage[NUM_INST-1] = 1'b1;
    full_run(100, 0, 0, 16, 400, 0);
    if (hold_cycles != 0 || wrap_hold_cycles != 0) error("hold raised by a single failing memory");
    end_case();

    case_name = "count_dense";
    garbage   = '0;
    full_run(90, 60, 0, 16, 300, 1);
    end_case();

    case_name = "stop_random";
    for (int n = 1; n <= 16; n += 5) full_run(70, 12, 1, n, 300, 1);
    end_case();

    case_name = "stop_dense";
    garbage   = '0;
    for (int i = 0; i < NUM_INST && i < 3; i++) garbage[i] = 1'b1;
    full_run(100, 0, 1, 16, 120, 0);
    end_case();

    // Every instance fails on every read and the stop comes before the first
    // vector is consumed, so only the vector hold keeps its FIFO from overflowing.
    case_name = "stop_all_fail";
    garbage   = '1;
    full_run(100, 0, 1, (NUM_INST > 16) ? 16 : ((NUM_INST > 2) ? NUM_INST - 2 : 1), 120, 0);
    garbage = '0;
    end_case();

    case_name = "stop_one_burst";
    garbage   = '0;
    full_run(80, 40, 1, 1, 100, 1);
    end_case();

    // ABORT once stopped, then a clean run
    case_name = "abort_stopped";
    read_pct  = 100;
    fail_pct  = 50;
    start_run(1, 1, 200);
    while (!stopped) tick();
    abort_to_end();
    if (log_written != 1) error("log lost its record at the abort");
    full_run(100, 5, 0, 16, 300, 0);
    end_case();

    // ABORT while fails are pending in count mode
    case_name = "abort_running";
    read_pct  = 90;
    fail_pct  = 30;
    start_run(0, 16, 400);
    repeat ($urandom_range(60, 200)) tick();
    abort_to_end();
    full_run(90, 5, 1, 4, 300, 0);
    end_case();

    // Core reset in mid-traffic, a read right after it, then a clean run
    case_name = "reset_mid_run";
    read_pct  = 90;
    fail_pct  = 30;
    start_run(1, 3, 400);
    repeat ($urandom_range(30, 120)) tick();
    reset_for(3, 1);
    host(OP_READ_REG, REG_LOG_BASE + 10'd2);
    wait_host();
    if (u_dut.overflow_r != '0 || u_dut.total_r != '0) error("counters kept across reset");
    full_run(90, 8, 1, 5, 300, 1);
    end_case();

    // Records across many pass starts on one seed
    case_name = "random_runs";
    for (int run = 0; run < 8; run++) begin
      read = $urandom_range(30, 100);
      fail = $urandom_range(1, 50);
      garbage = '0;
      if ($urandom_range(3) == 0) garbage[$urandom_range(NUM_INST-1)] = 1'b1;
      full_run(read, fail, 1'($urandom_range(1)), $urandom_range(1, 16), $urandom_range(50, 300),
               1);
    end
    end_case();

    // A transparent run: fail vectors reach the collector, which takes none of
    // them, in count mode and with a stop mode that MODE cannot carry into
    // such a run. The next run logs as usual.
    case_name = "transparent_ignores_fails";
    for (int stop_en = 0; stop_en < 2; stop_en++) begin
      garbage = '1;
      read_pct = 100;
      fail_pct = 0;
      transparent_run = 1;
      full_run(100, 0, 1'(stop_en), 1, 200, 1);
      if (pop_cycles != 0 || sends != 0 || drops != 0) error("fail taken in a transparent run");
      if (hold_cycles != 0) error("hold raised in a transparent run");
      if (stops != 0) error("stopped in a transparent run");
      if (log_written != 0 || u_dut.overflow_r != '0 || u_dut.total_r != '0)
        error("log counters moved in a transparent run");
      transparent_run = 0;
      garbage = '0;
      full_run(90, 10, 1'(stop_en), 4, 200, 1);
      if (stop_en == 0 && sends == 0) error("no record in the run after a transparent run");
    end
    end_case();

    $display("%0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

  // Watchdog
  initial begin
    #200_000_000;
    $display("FAIL watchdog in %s", case_name);
    $display("%0d passed, %0d failed", n_pass, n_fail + 1);
    $finish;
  end

endmodule
