// Fuse controller: image load through the chain, append-only programming, recovery and raw reads.
module cmb_fuse_ctrl
  import cmb_pkg::*;
  import cmb_fuse_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,  // core reset, i_por_n included
    input logic i_por_n,  // power-on reset alone, synchronized

    // registers 0x0C0 to 0x0DF
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // block state
    input  logic i_run_busy,
    input  logic i_chain_busy,
    input  logic i_ra_valid,
    input  logic i_chain_update,  // an UPDATE from the chain commands
    output logic o_busy,          // FUSE_STATUS.busy
    output logic o_irq,           // one cycle: a command or the power-on load ended
    output logic o_repair_valid,

    // fuse macro
    output logic [FUSE_ADDR_W-1:0] o_fuse_addr,
    output logic                   o_fuse_sense,
    input  logic [FUSE_WORD_W-1:0] i_fuse_rdata,
    output logic                   o_fuse_pgm,
    output logic [ FUSE_BIT_W-1:0] o_fuse_bit,

    // repair chain
    output logic                        o_fuse_clear,
    output logic                        o_fuse_capture,
    output logic                        o_fuse_update,
    output logic                        o_fuse_open,
    output logic                        o_fuse_go,
    output logic         [  INST_W-1:0] o_fuse_target,
    output repair_word_t                o_fuse_word,
    output logic                        o_fuse_subst,    // 1 load, 0 PROGRAM
    input  logic                        i_fuse_at,
    input  repair_word_t                i_fuse_word,     // collected segment, valid with i_fuse_at
    output logic                        o_fuse_close,
    input  logic                        i_fuse_closed,
    input  logic         [NUM_INST-1:0] i_prog_qualify
);

  // REGISTER ADDRESSES
  localparam logic [REG_ADDR_W-1:0] ADDR_CMD = REG_FUSE_BASE;
  localparam logic [REG_ADDR_W-1:0] ADDR_STATUS = REG_FUSE_BASE + 10'd1;
  localparam logic [REG_ADDR_W-1:0] ADDR_RETRY = REG_FUSE_BASE + 10'd2;
  localparam logic [REG_ADDR_W-1:0] ADDR_SENSE = REG_FUSE_BASE + 10'd3;
  localparam logic [REG_ADDR_W-1:0] ADDR_PULSE = REG_FUSE_BASE + 10'd4;
  localparam logic [REG_ADDR_W-1:0] ADDR_ADDR = REG_FUSE_BASE + 10'd5;
  localparam logic [REG_ADDR_W-1:0] ADDR_RDATA = REG_FUSE_BASE + 10'd6;
  localparam logic [REG_ADDR_W-1:0] ADDR_RCHECK = REG_FUSE_BASE + 10'd7;
  localparam logic [REG_ADDR_W-1:0] ADDR_IMAGE = REG_FUSE_BASE + 10'd8;

  localparam logic [RETRY_W-1:0] RETRY_RESET = 4'd3;
  localparam logic [SENSE_W-1:0] SENSE_RESET = 8'd8;
  localparam logic [PULSE_W-1:0] PULSE_RESET = 16'd450;
  localparam int unsigned CMD_W = 4;

  // Cycles from the last update or clear to the end of a load. The chain
  // applies an update to every wrapper within this time, so o_repair_valid
  // never rises ahead of the repair.
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic [2:0] {
    CTRL_IDLE,
    CTRL_ATTEMPT,    // segments cleared, walk started
    CTRL_WALK,
    CTRL_PROG,
    CTRL_READ_REQ,
    CTRL_READ_WAIT,
    CTRL_SETTLE,     // last update or clear of a load on its way
    CTRL_DONE        // results and interrupt in one cycle
  } ctrl_state_e;

  typedef enum logic [2:0] {
    JOB_POWER_ON,
    JOB_LOAD,
    JOB_PROGRAM,
    JOB_RECOVER,
    JOB_READ
  } job_e;

  ctrl_state_e                     state_r;
  ctrl_state_e                     state_nxt;
  job_e                            job_r;
  job_e                            job_nxt;
  logic         [   ATTEMPT_W-1:0] attempts_r;
  logic         [   ATTEMPT_W-1:0] attempts_nxt;
  fuse_result_e                    outcome_r;  // result of the running command
  fuse_result_e                    outcome_nxt;
  logic                            load_job;
  logic         [    SETTLE_W-1:0] settle_r;
  logic         [    SETTLE_W-1:0] settle_nxt;
  logic                            clear_set;
  logic                            update_set;
  logic                            clear_r;
  logic                            update_r;

  // Settings and READ results, core reset
  logic         [     RETRY_W-1:0] retry_load_r;
  logic         [     RETRY_W-1:0] retry_pgm_r;
  logic         [     SENSE_W-1:0] sense_len_r;
  logic         [     PULSE_W-1:0] pulse_len_r;
  logic         [ FUSE_ADDR_W-1:0] read_addr_r;
  fuse_read_t                      read_word_r;
  fuse_result_e                    result_r;

  // Load state, power-on reset only
  logic                            pending_r;
  logic                            repair_valid_r;
  logic                            last_blank_r;
  logic                            last_corrupt_r;
  logic                            last_interrupted_r;
  logic                            last_applied_r;
  logic                            last_void_r;
  logic         [     RETRY_W-1:0] last_attempts_r;
  logic         [  FUSE_POS_W-1:0] image_end_r;
  logic         [FUSE_COUNT_W-1:0] image_segments_r;
  logic         [FUSE_COUNT_W-1:0] image_records_r;

  // Units
  logic                            walk_start;
  logic                            walk_done;
  fuse_scan_t                      scan;
  logic                            walk_req_valid;
  logic         [ FUSE_ADDR_W-1:0] walk_req_addr;
  logic                            walk_open;
  logic                            walk_go;
  logic         [      INST_W-1:0] walk_target;
  repair_word_t                    walk_word;
  logic                            walk_close;
  logic                            walk_open_nxt;
  logic                            walk_go_nxt;
  logic                            walk_close_nxt;
  logic         [      INST_W-1:0] walk_target_nxt;
  logic                            prog_start;
  logic                            prog_done;
  fuse_result_e                    prog_result;
  logic                            prog_capture;
  logic                            prog_open;
  logic                            prog_go;
  logic         [      INST_W-1:0] prog_target;
  logic                            prog_close;
  logic                            prog_open_nxt;
  logic                            prog_go_nxt;
  logic                            prog_close_nxt;
  logic         [      INST_W-1:0] prog_target_nxt;
  logic                            prog_req_valid;
  logic                            prog_req_pgm;
  logic         [ FUSE_ADDR_W-1:0] prog_req_addr;
  logic         [  FUSE_BIT_W-1:0] prog_req_bit;
  logic                            port_req_valid;
  logic                            port_req_ready;
  logic         [ FUSE_ADDR_W-1:0] port_req_addr;
  logic                            rd_valid;
  fuse_read_t                      rd;
  logic                            pgm_done;

  // REQUEST REGISTER
  reg_req_t                        req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) req_r <= '0;
    else req_r <= i_reg_req;
  end

  // STATE OF OTHER UNITS
  // The repair controller drives these from logic, so they enter flops here
  // first. The extra cycle is never seen, because a command comes R cycles
  // after the previous access and the chain stays idle while this unit works.
  logic                chain_busy_r;
  logic                ra_valid_r;
  logic [NUM_INST-1:0] prog_qualify_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_busy_r   <= 1'b0;
      ra_valid_r     <= 1'b0;
      prog_qualify_r <= '0;
    end else begin
      chain_busy_r   <= i_chain_busy;
      ra_valid_r     <= i_ra_valid;
      prog_qualify_r <= i_prog_qualify;
    end
  end

  // REGISTER ACCESS
  reg_rsp_t                  rsp_nxt;
  reg_rsp_t                  rsp_r;
  logic                      reg_hit;
  logic                      reg_write;
  logic                      reg_read_only;
  logic     [     CMD_W-1:0] cmd_bits;
  logic                      cmd_multiple;
  logic                      cmd_blocked;
  logic                      cmd_refused;
  logic                      cmd_accept;
  logic                      reg_err;
  logic     [REG_DATA_W-1:0] read_value;

  assign reg_hit = req_r.valid && (req_r.addr >= ADDR_CMD) && (req_r.addr <= ADDR_IMAGE);
  assign reg_read_only = (req_r.addr == ADDR_STATUS) || (req_r.addr == ADDR_RDATA)
                      || (req_r.addr == ADDR_RCHECK) || (req_r.addr == ADDR_IMAGE);

  // Commands wait for the run, the chain and this block. A write of 0 does
  // nothing and is not refused.
  assign cmd_bits = req_r.wdata[CMD_W-1:0];
  assign cmd_multiple = !at_most_one(64'(cmd_bits));
  assign cmd_blocked = (cmd_bits != '0) && (i_run_busy || chain_busy_r || o_busy);
  assign cmd_refused = cmd_multiple || cmd_blocked || (cmd_bits[FUSE_PROGRAM] && !ra_valid_r);

  assign reg_err = reg_hit && req_r.write
                && (reg_read_only || ((req_r.addr == ADDR_CMD) && cmd_refused));
  assign reg_write = reg_hit && req_r.write && !reg_err;
  assign cmd_accept = reg_write && (req_r.addr == ADDR_CMD) && (cmd_bits != '0);

  always_comb begin
    read_value = '0;
    unique case (req_r.addr)
      ADDR_STATUS: begin
        read_value[0]     = o_busy;
        read_value[1]     = pending_r;
        read_value[2]     = last_blank_r;
        read_value[3]     = last_corrupt_r;
        read_value[4]     = last_interrupted_r;
        read_value[5]     = last_applied_r;
        read_value[6]     = last_void_r;
        read_value[11:8]  = last_attempts_r;
        read_value[14:12] = result_r;
      end
      ADDR_RETRY: begin
        read_value[3:0]  = retry_load_r;
        read_value[11:8] = retry_pgm_r;
      end
      ADDR_SENSE: read_value[SENSE_W-1:0] = sense_len_r;
      ADDR_PULSE: read_value[PULSE_W-1:0] = pulse_len_r;
      ADDR_ADDR:  read_value[FUSE_ADDR_W-1:0] = read_addr_r;
      ADDR_RDATA: read_value = read_word_r.raw[FUSE_DATA_W-1:0];
      ADDR_RCHECK: begin
        read_value[FUSE_CHECK_W-1:0] = read_word_r.raw[FUSE_WORD_W-1:FUSE_DATA_W];
        read_value[8]                = read_word_r.corrected;
        read_value[9]                = read_word_r.uncorrectable;
        read_value[10]               = read_word_r.blank;
        read_value[11]               = read_word_r.void_word;
      end
      ADDR_IMAGE: begin
        read_value[FUSE_POS_W-1:0] = image_end_r;
        read_value[23:16]          = image_segments_r;
        read_value[31:24]          = image_records_r;
      end
      default:    ;
    endcase
  end

  always_comb begin
    rsp_nxt       = REG_RSP_NONE;
    rsp_nxt.hit   = reg_hit;
    rsp_nxt.err   = reg_err;
    rsp_nxt.rdata = reg_hit ? read_value : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rsp_r <= REG_RSP_NONE;
    else rsp_r <= rsp_nxt;
  end

  assign o_reg_rsp = rsp_r;

  // SETTINGS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_load_r <= RETRY_RESET;
      retry_pgm_r  <= RETRY_RESET;
      sense_len_r  <= SENSE_RESET;
      pulse_len_r  <= PULSE_RESET;
      read_addr_r  <= '0;
    end else if (reg_write) begin
      unique case (req_r.addr)
        ADDR_RETRY: begin
          retry_load_r <= req_r.wdata[3:0];
          retry_pgm_r  <= req_r.wdata[11:8];
        end
        ADDR_SENSE: sense_len_r <= req_r.wdata[SENSE_W-1:0];
        ADDR_PULSE: pulse_len_r <= req_r.wdata[PULSE_W-1:0];
        ADDR_ADDR: read_addr_r <= req_r.wdata[FUSE_ADDR_W-1:0];
        default: ;
      endcase
    end
  end

  // COMMAND SEQUENCE
  logic retry;
  logic final_scan;

  assign load_job   = (job_r == JOB_POWER_ON) || (job_r == JOB_LOAD);
  assign retry      = scan.corrupt && (attempts_r <= ATTEMPT_W'(retry_load_r));
  assign final_scan = (state_r == CTRL_WALK) && walk_done && !retry;

  always_comb begin
    state_nxt    = state_r;
    job_nxt      = job_r;
    attempts_nxt = attempts_r;
    outcome_nxt  = outcome_r;
    settle_nxt   = settle_r;
    prog_start   = 1'b0;
    clear_set    = 1'b0;
    update_set   = 1'b0;

    unique case (state_r)
      // The power-on load goes first, while no command can be accepted.
      CTRL_IDLE: begin
        attempts_nxt = '0;
        if (pending_r) begin
          job_nxt   = JOB_POWER_ON;
          state_nxt = CTRL_ATTEMPT;
        end else if (cmd_accept) begin
          unique case (1'b1)
            cmd_bits[FUSE_LOAD]:    job_nxt = JOB_LOAD;
            cmd_bits[FUSE_PROGRAM]: job_nxt = JOB_PROGRAM;
            cmd_bits[FUSE_RECOVER]: job_nxt = JOB_RECOVER;
            default:                job_nxt = JOB_READ;
          endcase
          state_nxt = cmd_bits[FUSE_READ] ? CTRL_READ_REQ : CTRL_ATTEMPT;
        end
      end

      CTRL_ATTEMPT: begin
        attempts_nxt = attempts_r + 1'b1;
        clear_set    = load_job;
        state_nxt    = CTRL_WALK;
      end

      // Only a good image is applied, and a corrupt one is cleared again so
      // that no streamed record is left for a later chain UPDATE.
      CTRL_WALK: begin
        if (walk_done) begin
          if (retry) begin
            state_nxt = CTRL_ATTEMPT;
          end else if (load_job) begin
            outcome_nxt = scan.corrupt ? FUSE_RES_CORRUPT : FUSE_RES_OK;
            update_set  = !scan.corrupt && !scan.blank;
            clear_set   = scan.corrupt;
            settle_nxt  = SETTLE_W'(SETTLE_CYCLES);
            state_nxt   = scan.blank ? CTRL_DONE : CTRL_SETTLE;
          end else if ((job_r == JOB_PROGRAM) && !scan.corrupt) begin
            prog_start = 1'b1;
            state_nxt  = CTRL_PROG;
          end else if ((job_r == JOB_RECOVER) && scan.partial) begin
            prog_start = 1'b1;
            state_nxt  = CTRL_PROG;
          end else begin
            outcome_nxt = scan.corrupt ? FUSE_RES_CORRUPT : FUSE_RES_NOTHING;
            state_nxt   = CTRL_DONE;
          end
        end
      end

      CTRL_PROG: begin
        if (prog_done) begin
          outcome_nxt = prog_result;
          state_nxt   = CTRL_DONE;
        end
      end

      CTRL_READ_REQ: begin
        if (port_req_ready) state_nxt = CTRL_READ_WAIT;
      end

      CTRL_READ_WAIT: begin
        if (rd_valid) begin
          outcome_nxt = FUSE_RES_OK;
          state_nxt   = CTRL_DONE;
        end
      end

      CTRL_SETTLE: begin
        if (settle_r != '0) settle_nxt = settle_r - 1'b1;
        else if (!chain_busy_r) state_nxt = CTRL_DONE;
      end

      CTRL_DONE: state_nxt = CTRL_IDLE;

      default: state_nxt = CTRL_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= CTRL_IDLE;
      job_r       <= JOB_POWER_ON;
      attempts_r  <= '0;
      outcome_r   <= FUSE_RES_NONE;
      settle_r    <= '0;
      clear_r     <= 1'b0;
      update_r    <= 1'b0;
      result_r    <= FUSE_RES_NONE;
      read_word_r <= '0;
    end else begin
      state_r    <= state_nxt;
      job_r      <= job_nxt;
      attempts_r <= attempts_nxt;
      outcome_r  <= outcome_nxt;
      settle_r   <= settle_nxt;
      clear_r    <= clear_set;
      update_r   <= update_set;
      if (state_r == CTRL_DONE && job_r != JOB_POWER_ON) result_r <= outcome_r;
      if (state_r == CTRL_READ_WAIT && rd_valid) read_word_r <= rd;
    end
  end

  // LOAD RESULTS
  // These registers survive a core reset. Each takes its new value only
  // while the core is out of reset, so a load cut by a reset changes nothing
  // and runs again from the pending flag.
  logic load_end;
  logic load_good;

  assign load_end  = (state_r == CTRL_DONE) && load_job;
  assign load_good = !scan.corrupt && !scan.blank;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      pending_r          <= 1'b1;
      repair_valid_r     <= 1'b0;
      last_blank_r       <= 1'b0;
      last_corrupt_r     <= 1'b0;
      last_interrupted_r <= 1'b0;
      last_applied_r     <= 1'b0;
      last_void_r        <= 1'b0;
      last_attempts_r    <= '0;
      image_end_r        <= '0;
      image_segments_r   <= '0;
      image_records_r    <= '0;
    end else if (i_rst_n) begin
      if (load_end && (job_r == JOB_POWER_ON)) pending_r <= 1'b0;
      if ((load_end && !scan.corrupt) || i_chain_update) repair_valid_r <= 1'b1;
      if (load_end) begin
        last_blank_r       <= scan.blank;
        last_corrupt_r     <= scan.corrupt;
        last_interrupted_r <= scan.interrupted;
        last_applied_r     <= load_good;
        last_void_r        <= scan.void_seen;
        last_attempts_r    <= attempts_r[ATTEMPT_W-1] ? '1 : attempts_r[RETRY_W-1:0];
      end
      if (final_scan) begin
        image_end_r      <= scan.image_end;
        image_segments_r <= scan.segments;
        image_records_r  <= scan.records;
      end
    end
  end

  // UNITS
  logic [FUSE_POS_W-1:0] prog_position;

  assign walk_start    = (state_r == CTRL_ATTEMPT);
  assign prog_position = (job_r == JOB_RECOVER) ? scan.recover_pos : scan.image_end;

  cmb_fuse_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (walk_start),
      .i_stage     (load_job),
      .o_done      (walk_done),
      .o_scan      (scan),
      .o_req_valid (walk_req_valid),
      .i_req_ready (port_req_ready),
      .o_req_addr  (walk_req_addr),
      .i_rd_valid  (rd_valid),
      .i_rd        (rd),
      .o_open      (walk_open),
      .o_go        (walk_go),
      .o_target    (walk_target),
      .o_word      (walk_word),
      .i_at        (i_fuse_at && (state_r == CTRL_WALK)),
      .o_close     (walk_close),
      .i_closed    (i_fuse_closed && (state_r == CTRL_WALK)),
      .o_open_nxt  (walk_open_nxt),
      .o_go_nxt    (walk_go_nxt),
      .o_close_nxt (walk_close_nxt),
      .o_target_nxt(walk_target_nxt)
  );

  cmb_fuse_prog u_prog (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (prog_start),
      .i_recover   (job_r == JOB_RECOVER),
      .i_commit    (scan.partial_commit),
      .i_position  (prog_position),
      .i_retry     (retry_pgm_r),
      .o_done      (prog_done),
      .o_result    (prog_result),
      .i_qualify   (prog_qualify_r),
      .o_capture   (prog_capture),
      .o_open      (prog_open),
      .o_go        (prog_go),
      .o_target    (prog_target),
      .i_at        (i_fuse_at && (state_r == CTRL_PROG)),
      .i_word      (i_fuse_word),
      .o_close     (prog_close),
      .i_closed    (i_fuse_closed && (state_r == CTRL_PROG)),
      .o_open_nxt  (prog_open_nxt),
      .o_go_nxt    (prog_go_nxt),
      .o_close_nxt (prog_close_nxt),
      .o_target_nxt(prog_target_nxt),
      .o_req_valid (prog_req_valid),
      .i_req_ready (port_req_ready),
      .o_req_pgm   (prog_req_pgm),
      .o_req_addr  (prog_req_addr),
      .o_req_bit   (prog_req_bit),
      .i_rd_valid  (rd_valid),
      .i_rd        (rd),
      .i_pgm_done  (pgm_done)
  );

  // Only the unit of the current state requests. The walk asks for its first
  // word in the cycle in which it starts.
  assign port_req_valid = walk_req_valid || prog_req_valid || (state_r == CTRL_READ_REQ);
  always_comb begin
    if (walk_req_valid) port_req_addr = walk_req_addr;
    else if (prog_req_valid) port_req_addr = prog_req_addr;
    else port_req_addr = read_addr_r;
  end

  cmb_fuse_port u_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_sense_len (sense_len_r),
      .i_pulse_len (pulse_len_r),
      .i_req_valid (port_req_valid),
      .o_req_ready (port_req_ready),
      .i_req_pgm   (prog_req_pgm),
      .i_req_addr  (port_req_addr),
      .i_req_bit   (prog_req_bit),
      .o_rd_valid  (rd_valid),
      .o_rd        (rd),
      .o_pgm_done  (pgm_done),
      .o_fuse_addr (o_fuse_addr),
      .o_fuse_sense(o_fuse_sense),
      .i_fuse_rdata(i_fuse_rdata),
      .o_fuse_pgm  (o_fuse_pgm),
      .o_fuse_bit  (o_fuse_bit)
  );

  // CHAIN REQUESTS
  // The walk's and the programming unit's requests are merged here into
  // flops, from the values that their own request flops take next, so the
  // chain controller sees no logic of this unit and no extra cycle.
  logic              chain_open_r;
  logic              chain_go_r;
  logic              chain_close_r;
  logic              chain_subst_r;
  logic [INST_W-1:0] chain_target_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_open_r   <= 1'b0;
      chain_go_r     <= 1'b0;
      chain_close_r  <= 1'b0;
      chain_subst_r  <= 1'b1;
      chain_target_r <= '0;
    end else begin
      chain_open_r   <= walk_open_nxt || prog_open_nxt;
      chain_go_r     <= walk_go_nxt || prog_go_nxt;
      chain_close_r  <= walk_close_nxt || prog_close_nxt;
      chain_subst_r  <= (state_nxt != CTRL_PROG);
      chain_target_r <= (state_nxt == CTRL_PROG) ? prog_target_nxt : walk_target_nxt;
    end
  end

  // BUSY AND INTERRUPT
  // Both leave flops set from the next state. The pending flag changes only
  // while the core is out of reset, and the state is idle in reset.
  logic busy_r;
  logic irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      busy_r <= 1'b1;
    end else if (!i_rst_n) begin
      busy_r <= pending_r;
    end else begin
      busy_r <= (pending_r && !(load_end && (job_r == JOB_POWER_ON))) || (state_nxt != CTRL_IDLE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) irq_r <= 1'b0;
    else irq_r <= (state_nxt == CTRL_DONE);
  end

  // OUTPUTS
  // Each unit holds its chain requests low outside its own state.
  assign o_fuse_clear   = clear_r;
  assign o_fuse_capture = prog_capture;
  assign o_fuse_update  = update_r;
  assign o_fuse_open    = chain_open_r;
  assign o_fuse_go      = chain_go_r;
  assign o_fuse_target  = chain_target_r;
  assign o_fuse_word    = walk_word;
  assign o_fuse_subst   = chain_subst_r;
  assign o_fuse_close   = chain_close_r;
  assign o_irq          = irq_r;
  assign o_busy         = busy_r;
  assign o_repair_valid = repair_valid_r;

  logic unused;
  assign unused = ^{req_r.wdata[REG_DATA_W-1:16], read_word_r.data};

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned IDLE_BOUND = 16;
  localparam int unsigned OPS_BOUND = 1 << 17;

  function automatic int unsigned chain_length();
    int unsigned length = 0;
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      length += repair_seg_len(int'(cmb_cfg_pkg::INST[i].spare_rows),
                               int'(cmb_cfg_pkg::INST[i].spare_cols));
    end
    return length;
  endfunction

  localparam int unsigned WAIT_BOUND = chain_length() + 16;
  localparam int unsigned RETRY_MAX = (1 << RETRY_W) - 1;

  // Chain handshake state
  logic        rotation_r;  // opened, not yet closed
  logic        go_out_r;  // go sent, at not yet seen
  logic        close_out_r;
  logic        chain_wait;
  logic [11:0] wait_cycles_r;  // cycles since the last go or close

  assign chain_wait = ((o_fuse_go || go_out_r) && !i_fuse_at)
                   || ((o_fuse_close || close_out_r) && !i_fuse_closed);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotation_r    <= 1'b0;
      go_out_r      <= 1'b0;
      close_out_r   <= 1'b0;
      wait_cycles_r <= '0;
    end else begin
      if (o_fuse_open) rotation_r <= 1'b1;
      else if (i_fuse_closed) rotation_r <= 1'b0;
      if (o_fuse_go) go_out_r <= 1'b1;
      else if (i_fuse_at) go_out_r <= 1'b0;
      if (o_fuse_close) close_out_r <= 1'b1;
      else if (i_fuse_closed) close_out_r <= 1'b0;
      if (o_fuse_go || o_fuse_close) wait_cycles_r <= '0;
      else if (chain_wait) wait_cycles_r <= wait_cycles_r + 12'(wait_cycles_r != '1);
    end
  end

  logic [ 4:0] port_idle_r;  // busy cycles since the macro port last worked
  logic [19:0] ops_r;  // macro operations of the running command

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_busy) begin
      port_idle_r <= '0;
      ops_r       <= '0;
    end else begin
      if (o_fuse_sense || o_fuse_pgm || chain_wait || (state_r == CTRL_SETTLE)) begin
        port_idle_r <= '0;
      end else begin
        port_idle_r <= port_idle_r + 5'(port_idle_r != '1);
      end
      ops_r <= ops_r + 20'(port_req_valid && port_req_ready);
    end
  end

  a_busy_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(port_idle_r) < IDLE_BOUND);

  a_busy_ops_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ops_r) <= OPS_BOUND);

  a_one_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {walk_req_valid, prog_req_valid, state_r == CTRL_READ_REQ}
  ));

  a_walk_owns_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_req_valid |-> state_r == CTRL_WALK || state_r == CTRL_ATTEMPT);

  a_prog_owns_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prog_req_valid |-> state_r == CTRL_PROG);

  a_one_chain_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_fuse_clear, o_fuse_capture, o_fuse_update, o_fuse_open, o_fuse_go, o_fuse_close}
  ));

  a_open_after_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fuse_open |-> !rotation_r);

  a_go_after_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fuse_go |-> rotation_r && !go_out_r && !close_out_r);

  a_close_after_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fuse_close |-> rotation_r && !go_out_r && !close_out_r);

  a_at_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fuse_at |-> go_out_r);

  a_closed_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fuse_closed |-> close_out_r);

  a_steps_outside_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fuse_clear || o_fuse_capture || o_fuse_update |-> !rotation_r);

  a_rotation_closed_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CTRL_DONE |-> !rotation_r);

  a_go_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fuse_go |-> 32'(o_fuse_target) < NUM_INST);

  a_no_go_while_sensing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    go_out_r || close_out_r || o_fuse_go |-> !o_fuse_sense && !o_fuse_pgm);

  a_subst_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fuse_go |-> o_fuse_subst == load_job);

  a_clear_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fuse_clear |-> load_job);

  a_capture_in_program :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fuse_capture |-> job_r == JOB_PROGRAM);

  a_update_only_good_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fuse_update |-> load_job && state_r == CTRL_SETTLE && !scan.corrupt && !scan.blank);

  a_chain_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_cycles_r) <= WAIT_BOUND);

  a_irq_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq |=> !o_irq);

  a_command_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_accept |-> state_r == CTRL_IDLE);

  a_pending_means_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> o_busy);

  a_chain_requests_merged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fuse_open == (walk_open || prog_open)) && (o_fuse_go == (walk_go || prog_go)) &&
    (o_fuse_close == (walk_close || prog_close)) && (o_fuse_subst == (state_r != CTRL_PROG)) &&
    (o_fuse_target == ((state_r == CTRL_PROG) ? prog_target : walk_target)))
  else $error("cmb_fuse_ctrl: chain request flops differ from the units' requests");

  a_busy_from_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_busy == (pending_r || (state_r != CTRL_IDLE)));

  a_irq_from_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == (state_r == CTRL_DONE));

  // FUSE_STATUS.attempts holds at 15, and the count behind it never passes 16
  logic [RETRY_W-1:0] attempts_seen;

  assign attempts_seen = (attempts_r > ATTEMPT_W'(RETRY_MAX)) ? RETRY_W'(RETRY_MAX)
                       : attempts_r[RETRY_W-1:0];

  a_attempts_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_por_n)
    load_end |=> last_attempts_r == $past(
      attempts_seen
  ));

  a_attempts_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(attempts_r) <= RETRY_MAX + 1);
`endif

endmodule
