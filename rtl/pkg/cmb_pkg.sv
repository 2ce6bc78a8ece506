// Shared types, encodings and register map of the memory BIST block.
package cmb_pkg;

  // Every unit and build reads only part of these constants.
  /* verilator lint_off UNUSEDPARAM */

  // LIMITS
  localparam int unsigned MAX_INST = 32;
  localparam int unsigned INST_W = 5;
  localparam int unsigned MAX_ROM = 4;
  localparam int unsigned ROM_IDX_W = 2;
  localparam int unsigned DATA_W_MAX = 144;
  localparam int unsigned BIT_IDX_W = 8;
  localparam int unsigned ADDR_W_MAX = 16;
  localparam int unsigned AW_W = 5;  // holds 0..16
  localparam int unsigned DEPTH_W = 17;  // holds 1..65536
  localparam int unsigned BANK_W_MAX = 2;
  localparam int unsigned ROW_W_MAX = 16;
  localparam int unsigned COL_W_MAX = 4;
  localparam int unsigned MAX_COLMUX = 16;
  localparam int unsigned MAX_READ_LAT = 3;
  localparam int unsigned MAX_SPARE_ROWS = 4;
  localparam int unsigned MAX_SPARE_COLS = 2;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned BUDGET_W = 16;
  localparam int unsigned FAIL_CNT_W = 16;

  // REGISTER ACCESS
  localparam int unsigned REG_ADDR_W = 10;  // word address
  localparam int unsigned REG_DATA_W = 32;

  // MICROCODE
  localparam int unsigned UCODE_DEPTH = 64;
  localparam int unsigned PC_W = 6;
  localparam int unsigned INSTR_W = 48;
  localparam int unsigned OPCODE_W = 4;
  localparam int unsigned MAX_OPS = 8;
  localparam int unsigned OP_IDX_W = 3;
  localparam int unsigned HAMMER_W = 8;
  localparam int unsigned REPEAT_W = 16;
  localparam int unsigned PAUSE_W = 32;
  localparam int unsigned LOOP_DEPTH = 4;
  localparam int unsigned STEP_W = 32;
  localparam int unsigned ITER_W = 8;
  localparam int unsigned WALK_W = 8;
  localparam int unsigned LFSR_W = 32;
  localparam int unsigned NUM_PATTERNS = 8;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 32'hACE1_2468;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 32'h0040_0007;  // x^32 + x^22 + x^2 + x + 1
  localparam logic [STEP_W-1:0] STEP_BUDGET_RESET = 32'h0010_0000;
  localparam logic [BUDGET_W-1:0] TOGGLE_BUDGET_RESET = 16'hFFFF;

  typedef enum logic [OPCODE_W-1:0] {
    OPC_END       = 4'h0,
    OPC_ELEMENT   = 4'h1,
    OPC_BG_BEGIN  = 4'h2,
    OPC_BG_END    = 4'h3,
    OPC_REP_BEGIN = 4'h4,
    OPC_REP_END   = 4'h5,
    OPC_PAUSE     = 4'h6
  } opcode_e;

  typedef enum logic [1:0] {
    OP_WRITE     = 2'd0,
    OP_READ      = 2'd1,  // read and compare
    OP_READ_NCMP = 2'd2,  // read, result ignored
    OP_IDLE      = 2'd3
  } op_kind_e;

  typedef enum logic [1:0] {
    AM_LINEAR     = 2'd0,
    AM_COMPLEMENT = 2'd1,
    AM_POW2       = 2'd2,
    AM_RESERVED   = 2'd3
  } addr_mode_e;

  typedef enum logic [2:0] {
    PAT_SOLID       = 3'd0,
    PAT_CHECKER     = 3'd1,
    PAT_ROW_STRIPE  = 3'd2,
    PAT_COL_STRIPE  = 3'd3,
    PAT_WALK_ONES   = 3'd4,
    PAT_WALK_ZEROS  = 3'd5,
    PAT_ADDR_UNIQUE = 3'd6,
    PAT_LFSR        = 3'd7
  } pattern_e;

  typedef struct packed {
    op_kind_e kind;
    logic     pol;
  } op_t;

  // Instruction fields, bit 47 down to bit 0
  typedef struct packed {
    opcode_e             opcode;    // 47:44
    logic                dir;       // 43     0 up, 1 down
    logic                order;     // 42     0 column fast, 1 row fast
    addr_mode_e          mode;      // 41:40
    logic [3:0]          pow_bit;   // 39:36
    logic [OP_IDX_W-1:0] last_op;   // 35:33  number of operations minus one
    logic [HAMMER_W-1:0] hammer;    // 32:25  extra issues of every write
    logic                reserved;  // 24
    op_t [MAX_OPS-1:0]   ops;       // 23:0   op 0 in bits 2:0
  } elem_instr_t;

  typedef struct packed {
    opcode_e                 opcode;     // 47:44
    logic [NUM_PATTERNS-1:0] pat_mask;   // 43:36
    logic [WALK_W-1:0]       walk_last;  // 35:28
    logic [27:0]             reserved;   // 27:0
  } bg_instr_t;

  typedef struct packed {
    opcode_e             opcode;    // 47:44
    logic [REPEAT_W-1:0] count;     // 43:28  body runs count + 1 times
    logic [27:0]         reserved;  // 27:0
  } rep_instr_t;

  typedef struct packed {
    opcode_e            opcode;    // 47:44
    logic [11:0]        reserved;  // 43:32
    logic [PAUSE_W-1:0] cycles;    // 31:0   pause lasts cycles + 1
  } pause_instr_t;

  // ERROR CODES
  typedef enum logic [3:0] {
    ERR_NONE            = 4'h0,
    ERR_ILLEGAL_OPCODE  = 4'h1,
    ERR_STACK_OVERFLOW  = 4'h2,
    ERR_STACK_UNDERFLOW = 4'h3,
    ERR_PC_RANGE        = 4'h4,
    ERR_STEP_BUDGET     = 4'h5,
    ERR_NO_INSTANCE     = 4'h6,
    ERR_T_FIRST_OP      = 4'h7,  // transparent: element does not begin with a read
    ERR_T_READ_POL      = 4'h8,  // transparent: read polarity differs from the state
    ERR_T_STATE         = 4'h9,  // transparent: state not 0 at a loop boundary or END
    ERR_T_STOP          = 4'hA,  // START refused: transparent with stop mode
    ERR_T_RETEST        = 4'hB,  // START refused: transparent with repair and retest
    ERR_T_ROM           = 4'hC   // START refused: transparent with a ROM run
  } err_code_e;

  // PROGRAM SOURCE
  typedef enum logic [1:0] {
    SRC_BUILTIN_SET = 2'd0,
    SRC_BUILTIN_ONE = 2'd1,
    SRC_UCODE       = 2'd2,
    SRC_ROM_TEST    = 2'd3
  } prog_src_e;

  typedef enum logic [2:0] {
    ALG_MARCH_CM       = 3'd0,
    ALG_MARCH_RAW      = 3'd1,
    ALG_CHECKER        = 3'd2,
    ALG_ADDR_DEC       = 3'd3,
    ALG_TRANS_MARCH_CM = 3'd4   // 5 to 7 reserved
  } builtin_alg_e;

  // TRANSPARENT RUN PASS OF A SLOT
  typedef enum logic [2:0] {
    TM_OFF     = 3'd0,  // not a transparent run
    TM_PREDICT = 3'd1,  // prediction pass
    TM_TEST    = 3'd2,  // test pass
    TM_CHECK   = 3'd3,  // end of a test pass, compare the signatures (kind idle)
    TM_CLOSE   = 3'd4   // end of an aborted test pass, no compare (kind idle)
  } tmode_e;

  // SLOT COMMAND
  typedef struct packed {
    pattern_e          pattern;
    logic [WALK_W-1:0] walk;
    logic [LFSR_W-1:0] lfsr;
  } bg_t;

  typedef struct packed {
    logic [PC_W-1:0]     pc;
    logic [OP_IDX_W-1:0] op;
    logic [ITER_W-1:0]   iter;
  } tag_t;

  typedef struct packed {
    tmode_e     tmode;
    op_kind_e   kind;
    logic       pol;
    logic       first;    // first slot of an element, counters load
    logic       advance;  // last slot at an address, counters step after it
    logic       clear;    // run start, per-run state clears
    logic       dir;
    logic       order;
    addr_mode_e mode;
    logic [3:0] pow_bit;
    bg_t        bg;
    tag_t       tag;
  } slot_t;

  localparam slot_t SLOT_IDLE = '{
      tmode: TM_OFF,
      kind: OP_IDLE,
      mode: AM_LINEAR,
      bg: '{pattern: PAT_SOLID, walk: '0, lfsr: '0},
      tag: '0,
      default: '0
  };

  // WRAPPER ADDRESS
  typedef struct packed {
    logic [BANK_W_MAX-1:0] bank;
    logic [ROW_W_MAX-1:0]  row;
    logic [COL_W_MAX-1:0]  col;
  } mem_addr_t;

  // FAIL RECORD, one log entry
  typedef struct packed {
    logic [INST_W-1:0]     inst;
    mem_addr_t             addr;
    tag_t                  tag;
    bg_t                   bg;
    logic [DATA_W_MAX-1:0] bits;
  } fail_rec_t;

  // REPAIR WORD
  localparam int unsigned ROW_ADDR_W = BANK_W_MAX + ROW_W_MAX;

  typedef struct packed {
    logic                  en;
    logic [ROW_ADDR_W-1:0] addr;  // {bank, row}
  } spare_row_t;

  typedef struct packed {
    logic                 en;
    logic [BIT_IDX_W-1:0] bit_idx;
  } spare_col_t;

  typedef struct packed {
    spare_col_t [MAX_SPARE_COLS-1:0] cols;
    spare_row_t [MAX_SPARE_ROWS-1:0] rows;
  } repair_word_t;

  localparam int unsigned REPAIR_W = $bits(repair_word_t);
  localparam int unsigned SPARE_ROW_W = $bits(spare_row_t);
  localparam int unsigned SPARE_COL_W = $bits(spare_col_t);

  // REPAIR CHAIN
  // A segment holds only the spares of its instance, rows from bit 0 and then
  // columns, each in repair word field order.
  localparam int unsigned CHAIN_LAT = 3;  // controller to every segment
  localparam int unsigned CHAIN_WORDS = 3;  // CHAIN_WORD0 to CHAIN_WORD2

  typedef struct packed {
    logic shift;
    logic capture;
    logic use_analysis;  // with capture, the merged word may be taken
    logic update;
    logic clear;
  } chain_cmd_t;

  function automatic int unsigned repair_seg_len(input int unsigned spare_rows,
                                                 input int unsigned spare_cols);
    return spare_rows * SPARE_ROW_W + spare_cols * SPARE_COL_W;
  endfunction

  function automatic logic [REPAIR_W-1:0] repair_compress(
      input repair_word_t word, input int unsigned spare_rows, input int unsigned spare_cols);
    logic [REPAIR_W-1:0] bits = '0;
    for (int unsigned k = 0; k < MAX_SPARE_ROWS; k++) begin
      if (k < spare_rows) bits[k*SPARE_ROW_W+:SPARE_ROW_W] = word.rows[k];
    end
    for (int unsigned k = 0; k < MAX_SPARE_COLS; k++) begin
      if (k < spare_cols) bits[spare_rows*SPARE_ROW_W+k*SPARE_COL_W+:SPARE_COL_W] = word.cols[k];
    end
    return bits;
  endfunction

  function automatic repair_word_t repair_expand(input logic [REPAIR_W-1:0] bits,
                                                 input int unsigned spare_rows,
                                                 input int unsigned spare_cols);
    repair_word_t word = '0;
    for (int unsigned k = 0; k < MAX_SPARE_ROWS; k++) begin
      if (k < spare_rows) word.rows[k] = bits[k*SPARE_ROW_W+:SPARE_ROW_W];
    end
    for (int unsigned k = 0; k < MAX_SPARE_COLS; k++) begin
      if (k < spare_cols) word.cols[k] = bits[spare_rows*SPARE_ROW_W+k*SPARE_COL_W+:SPARE_COL_W];
    end
    return word;
  endfunction

  typedef enum logic [1:0] {
    RA_CLEAN        = 2'd0,
    RA_REPAIRABLE   = 2'd1,
    RA_UNREPAIRABLE = 2'd2,
    RA_NOT_RUN      = 2'd3
  } ra_verdict_e;

  // FUSES
  localparam int unsigned FUSE_DATA_W = 32;
  localparam int unsigned FUSE_CHECK_W = 7;
  localparam int unsigned FUSE_WORD_W = FUSE_DATA_W + FUSE_CHECK_W;
  localparam int unsigned FUSE_WORDS = 256;
  localparam int unsigned FUSE_ADDR_W = 8;
  localparam int unsigned FUSE_BIT_W = 6;
  localparam logic [FUSE_DATA_W-1:0] FUSE_COMMIT = 32'hF3CF_3CF3;
  localparam logic [15:0] FUSE_HEADER_TAG = 16'hC5B0;
  localparam logic [FUSE_DATA_W-1:0] CRC32C_POLY = 32'h1EDC_6F41;

  // TAP
  localparam int unsigned IR_W = 4;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_REGACC = 4'h8;
  localparam logic [IR_W-1:0] IR_BYPASS = 4'hF;
  localparam logic [31:0] IDCODE_RESET = 32'h0C3B_5001;
  localparam int unsigned REGACC_DR_W = 44;

  typedef struct packed {
    logic                  valid;  // 43
    logic                  write;  // 42
    logic [REG_ADDR_W-1:0] addr;   // 41:32
    logic [REG_DATA_W-1:0] wdata;  // 31:0
  } regacc_cmd_t;

  typedef struct packed {
    logic [6:0]            reserved;    // 43:37
    logic                  pending;     // 36  request launched, no response yet
    logic                  met_reset;   // 35  request met a reset, performed at most once
    logic                  core_reset;  // 34  core in reset, nothing performed
    logic                  error;       // 33  refused or unmapped
    logic                  done;        // 32  response of the last request is valid
    logic [REG_DATA_W-1:0] rdata;       // 31:0
  } regacc_rsp_t;

  // REGISTER MAP (word addresses)
  localparam logic [REG_ADDR_W-1:0] REG_ID = 10'h000;
  localparam logic [REG_ADDR_W-1:0] REG_BUILD = 10'h001;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 10'h002;
  localparam logic [REG_ADDR_W-1:0] REG_MODE = 10'h003;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 10'h004;
  localparam logic [REG_ADDR_W-1:0] REG_INST_SEL = 10'h005;
  localparam logic [REG_ADDR_W-1:0] REG_TOGGLE_BUDGET = 10'h006;
  localparam logic [REG_ADDR_W-1:0] REG_STEP_BUDGET = 10'h007;
  localparam logic [REG_ADDR_W-1:0] REG_RUN_CYCLES = 10'h008;
  localparam logic [REG_ADDR_W-1:0] REG_INST_FAIL = 10'h009;
  localparam logic [REG_ADDR_W-1:0] REG_UCODE_ADDR = 10'h00A;
  localparam logic [REG_ADDR_W-1:0] REG_UCODE_LO = 10'h00B;
  localparam logic [REG_ADDR_W-1:0] REG_UCODE_HI = 10'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_EN = 10'h00D;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS = 10'h00E;
  localparam logic [REG_ADDR_W-1:0] REG_GROUP = 10'h00F;
  localparam logic [REG_ADDR_W-1:0] REG_PC = 10'h010;
  localparam logic [REG_ADDR_W-1:0] REG_STEPS = 10'h011;
  localparam logic [REG_ADDR_W-1:0] REG_OVERWEIGHT = 10'h012;
  localparam logic [REG_ADDR_W-1:0] REG_BYTE_MASK = 10'h013;
  localparam logic [REG_ADDR_W-1:0] REG_START_ERR = 10'h014;
  localparam logic [REG_ADDR_W-1:0] REG_FAIL_COUNT = 10'h020;  // + instance, 32 words
  localparam logic [REG_ADDR_W-1:0] REG_LOG_BASE = 10'h040;  // diagnostics block
  localparam logic [REG_ADDR_W-1:0] REG_RA_BASE = 10'h060;  // repair block
  localparam logic [REG_ADDR_W-1:0] REG_FUSE_BASE = 10'h0C0;  // fuse block
  localparam logic [REG_ADDR_W-1:0] REG_ROM_BASE = 10'h0E0;  // ROM test block
  localparam logic [REG_ADDR_W-1:0] REG_LOG_RECORDS = 10'h100;  // 16 records x 8 words
  localparam logic [REG_ADDR_W-1:0] REG_TRANS_BASE = 10'h200;  // 16 words per instance

  // CTRL bits, write one to act, reads zero
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_RESUME = 2;

  // MODE fields
  typedef struct packed {
    logic [13:0]  reserved;     // 31:18
    logic         transparent;  // 17     transparent run
    logic         retest;       // 16     repair and retest
    logic [3:0]   stop_n;       // 15:12  stop after stop_n + 1 records
    logic         stop_en;      // 11
    logic [5:0]   reserved2;    // 10:5
    builtin_alg_e alg;          // 4:2
    prog_src_e    src;          // 1:0
  } mode_reg_t;

  // STATUS fields
  typedef struct packed {
    logic [11:0] reserved;      // 31:20
    logic        repair_valid;  // 19
    logic        fuse_busy;     // 18
    logic        ra_valid;      // 17
    logic        overweight;    // 16  an instance exceeded the budget alone
    logic [3:0]  reserved2;     // 15:12
    err_code_e   err_code;      // 11:8
    logic        reserved3;     // 7
    logic        stopped;       // 6
    logic        aborted;       // 5
    logic        error;         // 4
    logic        fail;          // 3
    logic        done;          // 2
    logic        busy;          // 1
    logic        core_ready;    // 0  always one when readable
  } status_reg_t;

  // IRQ bits
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_STOPPED = 2;
  localparam int unsigned IRQ_FUSE = 3;

  // INSTANCE CONFIGURATION
  typedef struct packed {
    logic [DEPTH_W-1:0]                   depth;       // words, banks * rows * colmux
    logic [2:0]                           banks;       // 1, 2 or 4
    logic [DEPTH_W-1:0]                   rows;        // rows per bank, any value
    logic [4:0]                           colmux;      // 1, 2, 4, 8 or 16
    logic [BIT_IDX_W:0]                   width;       // data bits, 1 to 144
    logic [1:0]                           read_lat;    // 1 to 3
    logic                                 ecc;         // memory corrects internally, bypass in test
    logic                                 byte_write;  // width is a multiple of 8
    logic [2:0]                           spare_rows;  // 0 to 4
    logic [1:0]                           spare_cols;  // 0 to 2
    logic [WEIGHT_W-1:0]                  weight;      // toggle weight
    logic [MAX_COLMUX-1:0][COL_W_MAX-1:0] col_map;     // logical column to physical column
    logic [DATA_W_MAX-1:0][BIT_IDX_W-1:0] bit_map;     // logical bit to physical bit
  } inst_cfg_t;

  typedef struct packed {
    logic [DEPTH_W-1:0] depth;
    logic [BIT_IDX_W:0] width;
    logic [1:0]         read_lat;
  } rom_cfg_t;

  // CONSTANT HELPERS
  function automatic int unsigned clog2_min1(input int unsigned value);
    return (value <= 1) ? 1 : $clog2(value);
  endfunction

  // Ones in the bits below an instance or ROM width
  function automatic logic [DATA_W_MAX-1:0] data_width_mask(input int unsigned width);
    logic [DATA_W_MAX-1:0] mask;
    for (int unsigned b = 0; b < DATA_W_MAX; b++) mask[b] = (b < width);
    return mask;
  endfunction

  function automatic logic [DATA_W_MAX-1:0][BIT_IDX_W-1:0] bit_map_identity();
    logic [DATA_W_MAX-1:0][BIT_IDX_W-1:0] map;
    for (int unsigned b = 0; b < DATA_W_MAX; b++) map[b] = BIT_IDX_W'(b);
    return map;
  endfunction

  // Adjacent physical bits swapped in pairs, a common mirrored layout
  function automatic logic [DATA_W_MAX-1:0][BIT_IDX_W-1:0] bit_map_pair_swap();
    logic [DATA_W_MAX-1:0][BIT_IDX_W-1:0] map;
    for (int unsigned b = 0; b < DATA_W_MAX; b++) map[b] = BIT_IDX_W'(b ^ 1);
    return map;
  endfunction

  // Bit order reversed within the instance width
  function automatic logic [DATA_W_MAX-1:0][BIT_IDX_W-1:0] bit_map_reverse(
      input int unsigned width);
    logic [DATA_W_MAX-1:0][BIT_IDX_W-1:0] map;
    for (int unsigned b = 0; b < DATA_W_MAX; b++) begin
      map[b] = (b < width) ? BIT_IDX_W'(width - 1 - b) : BIT_IDX_W'(b);
    end
    return map;
  endfunction

  function automatic logic [MAX_COLMUX-1:0][COL_W_MAX-1:0] col_map_identity();
    logic [MAX_COLMUX-1:0][COL_W_MAX-1:0] map;
    for (int unsigned c = 0; c < MAX_COLMUX; c++) map[c] = COL_W_MAX'(c);
    return map;
  endfunction

  // Gray-order columns, as in a folded bit line layout
  function automatic logic [MAX_COLMUX-1:0][COL_W_MAX-1:0] col_map_gray();
    logic [MAX_COLMUX-1:0][COL_W_MAX-1:0] map;
    for (int unsigned c = 0; c < MAX_COLMUX; c++) map[c] = COL_W_MAX'(c ^ (c >> 1));
    return map;
  endfunction

  // Fabric levels for a fan-out of at most eight per node
  function automatic int unsigned fabric_levels(input int unsigned num_inst);
    return (num_inst <= 8) ? 1 : ((num_inst <= 64) ? 2 : 3);
  endfunction

  // PIPELINE CONSTANTS
  // Slot issued at the root in cycle t: wrapper i_slot at t + FABRIC_LAT, per-slot
  // fail flag out of the wrapper WRAP_FLAG_LAT cycles later, back at the root after
  // RETURN_LAT more.
  localparam int unsigned WRAP_FRONT_LAT = 3;  // receive, decode, stimulus
  localparam int unsigned WRAP_CMP_LAT = 2;  // compare 1, compare 2
  localparam int unsigned WRAP_FLAG_LAT = WRAP_FRONT_LAT + MAX_READ_LAT + WRAP_CMP_LAT;
  localparam int unsigned RETURN_LAT = 2;

  // REGISTER BLOCK BUS
  // An access served in cycle s leaves the register file's request register in
  // s + 1 as a one-cycle pulse. Every unit that owns registers takes it into
  // its own request register with no logic in front (s + 2), judges and
  // performs it in that cycle, and drives its answer from a response register
  // in s + 3: hit when it maps the address, err for a refused write, and the
  // read value. It performs a write only when it answers hit without err. At
  // most one access is in flight, so a response register may hold its value
  // until the next request.
  localparam int unsigned REG_UNIT_LAT = 2;  // o_reg_req to o_reg_rsp of an owner unit
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
  } reg_req_t;

  typedef struct packed {
    logic                  hit;
    logic                  err;
    logic [REG_DATA_W-1:0] rdata;
  } reg_rsp_t;

  localparam reg_rsp_t REG_RSP_NONE = '0;

  // TRANSPARENT RUNS
  localparam int unsigned TSIG_W = 32;
  localparam int unsigned TSIG_LANES = (DATA_W_MAX + TSIG_W - 1) / TSIG_W;  // 5
  localparam logic [TSIG_W-1:0] TSIG_SEED = 32'hFFFF_FFFF;
  localparam logic [TSIG_W-1:0] TSIG_POLY = 32'h04C1_1DB7;

  // Turnaround G: idle slots between a read and the next write at the same
  // address in a test pass, the build's largest read latency plus the content
  // register.
  function automatic int unsigned trans_gap(input int unsigned read_lat_max);
    return read_lat_max + 1;
  endfunction

  // WRAPPER WORD READS
  // The register file's request leaves a register, reaches every wrapper
  // through a registered fan-out of fabric_levels() registers, each wrapper
  // answers from a register (the addressed word when it is addressed and valid
  // is set, else 0), and the answers return up a registered OR tree of
  // fabric_levels() registers. clear (START accepted) clears the count of
  // every wrapper. lost_clear with valid clears the addressed wrapper's
  // content-lost bit.
  localparam int unsigned WRAP_WORD_W = 32;
  localparam int unsigned WRAP_WORD_IDX_W = 4;
  localparam int unsigned TRANS_WORDS = 16;  // register words per instance
  localparam logic [WRAP_WORD_IDX_W-1:0] WORD_SIG_PRED = 4'd0;  // + lane, 0 to 4
  localparam logic [WRAP_WORD_IDX_W-1:0] WORD_SIG_TEST = 4'd8;  // + lane, 8 to 12
  localparam logic [WRAP_WORD_IDX_W-1:0] WORD_FAIL_COUNT = 4'd14;  // FAIL_COUNT[inst]
  localparam logic [WRAP_WORD_IDX_W-1:0] WORD_TSTATE = 4'd15;  // [0] content lost

  typedef struct packed {
    logic                       valid;       // read of word `word` of instance inst
    logic                       clear;       // every wrapper clears its count
    logic                       lost_clear;  // with valid, clear content lost
    logic [INST_W-1:0]          inst;
    logic [WRAP_WORD_IDX_W-1:0] word;
  } cnt_req_t;

  function automatic int unsigned count_lat(input int unsigned num_inst);  // o_cnt_req to i_cnt
    return 2 * fabric_levels(num_inst) + 1;
  endfunction

  // FAIL RECORD RETURN
  // The collector's pop and send vectors leave registers and reach the wrappers
  // through a registered fan-out of fabric_levels() registers. A wrapper pops its
  // head entry on pop, and on pop with send drives that entry from a register in
  // the next cycle (0 otherwise). The entries return up a registered OR tree of
  // fabric_levels() registers to the collector's one record input.
  function automatic int unsigned record_lat(input int unsigned num_inst);  // o_pop to i_rec
    return 2 * fabric_levels(num_inst) + 1;
  endfunction

  // HOLD WINDOW AND FIFO DEPTH
  // W: slots that can still reach a fail FIFO after it decides to hold: the
  // wrapper's hold register, the return tree, the root, the fabric and the
  // wrapper pipeline. P: push to pop, the return tree, the collector's pop
  // register and the pop fan-out. Every fail FIFO holds W + P entries.
  function automatic int unsigned hold_window(input int unsigned num_inst);
    return 1 + RETURN_LAT + 1 + fabric_levels(num_inst) + WRAP_FLAG_LAT;
  endfunction

  function automatic int unsigned push_pop_lat(input int unsigned num_inst);
    return RETURN_LAT + 1 + fabric_levels(num_inst);
  endfunction

  function automatic int unsigned fail_fifo_depth(input int unsigned num_inst);
    return hold_window(num_inst) + push_pop_lat(num_inst);
  endfunction

  // FAIL CAPTURE
  localparam int unsigned LOG_RECORDS = 16;
  localparam int unsigned LOG_WORDS = 8;

  typedef struct packed {
    mem_addr_t             addr;
    logic [DATA_W_MAX-1:0] bits;
  } fail_entry_t;

  // FUSE COMMAND RESULTS
  typedef enum logic [2:0] {
    FUSE_RES_NONE    = 3'd0,
    FUSE_RES_OK      = 3'd1,
    FUSE_RES_NOTHING = 3'd2,
    FUSE_RES_NO_ROOM = 3'd3,
    FUSE_RES_VERIFY  = 3'd4,
    FUSE_RES_CORRUPT = 3'd5
  } fuse_result_e;

  // CHAIN AND FUSE COMMAND BITS
  localparam int unsigned CHAIN_CAPTURE = 0;
  localparam int unsigned CHAIN_SHIFT = 1;
  localparam int unsigned CHAIN_UPDATE = 2;
  localparam int unsigned CHAIN_REPLACE = 3;
  localparam int unsigned FUSE_LOAD = 0;
  localparam int unsigned FUSE_PROGRAM = 1;
  localparam int unsigned FUSE_RECOVER = 2;
  localparam int unsigned FUSE_READ = 3;

  /* verilator lint_on UNUSEDPARAM */

endpackage
