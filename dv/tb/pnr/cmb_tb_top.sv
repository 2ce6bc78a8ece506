// Harness top of the pnr build: the layout top with its fakeram models.
module cmb_tb_top
  import cmb_pkg::*;
#(
    localparam bit HAS_REPAIR = cmb_cfg_pkg::HAS_REPAIR,
    localparam bit HAS_DIAG = cmb_cfg_pkg::HAS_DIAG,
    localparam bit HAS_ROM = cmb_cfg_pkg::HAS_ROM,
    localparam bit HAS_APB = cmb_cfg_pkg::HAS_APB,
    localparam int unsigned N = cmb_cfg_pkg::NUM_INST,
    localparam int unsigned R = cmb_cfg_pkg::NUM_ROM
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_por_n,
    input  logic                                           i_tck,
    input  logic                                           i_tms,
    input  logic                                           i_tdi,
    input  logic                                           i_trst_n,
    output logic                                           o_tdo,
    output logic                                           o_tdo_en,
    input  logic                                           i_psel,
    input  logic                                           i_penable,
    input  logic                                           i_pwrite,
    input  logic         [           11:0]                 i_paddr,
    input  logic         [           31:0]                 i_pwdata,
    input  logic         [            3:0]                 i_pstrb,
    input  logic         [            2:0]                 i_pprot,
    output logic         [           31:0]                 o_prdata,
    output logic                                           o_pready,
    output logic                                           o_pslverr,
    output logic                                           o_irq,
    output logic                                           o_busy,
    output logic                                           o_done,
    output logic                                           o_fail,
    output logic                                           o_repair_valid,
    output logic         [FUSE_ADDR_W-1:0]                 o_fuse_addr,
    output logic                                           o_fuse_sense,
    input  logic         [FUSE_WORD_W-1:0]                 i_fuse_rdata,
    output logic                                           o_fuse_pgm,
    output logic         [ FUSE_BIT_W-1:0]                 o_fuse_bit,
    output logic         [          N-1:0]                 o_mem_ce,
    output logic         [          N-1:0]                 o_mem_we,
    output logic         [          N-1:0][ADDR_W_MAX-1:0] o_mem_addr,
    output logic         [          N-1:0][DATA_W_MAX-1:0] o_mem_wdata,
    output logic         [          N-1:0][DATA_W_MAX-1:0] o_mem_wmask,
    output logic         [          N-1:0]                 o_mem_ecc_bypass,
    input  logic         [          N-1:0][DATA_W_MAX-1:0] i_mem_rdata,
    output repair_word_t [          N-1:0]                 o_mem_repair,
    output logic         [          N-1:0]                 o_test_mode,
    input  logic         [          N-1:0]                 i_fn_ce,
    input  logic         [          N-1:0]                 i_fn_we,
    input  logic         [          N-1:0][ADDR_W_MAX-1:0] i_fn_addr,
    input  logic         [          N-1:0][DATA_W_MAX-1:0] i_fn_wdata,
    input  logic         [          N-1:0][DATA_W_MAX-1:0] i_fn_wmask,
    output logic         [          N-1:0][DATA_W_MAX-1:0] o_fn_rdata,
    output logic         [          R-1:0]                 o_rom_ce,
    output logic         [          R-1:0][ADDR_W_MAX-1:0] o_rom_addr,
    input  logic         [          R-1:0][DATA_W_MAX-1:0] i_rom_rdata,
    output logic         [          R-1:0]                 o_rom_test_mode,
    input  logic         [          R-1:0]                 i_fn_rom_ce,
    input  logic         [          R-1:0][ADDR_W_MAX-1:0] i_fn_rom_addr,
    output logic         [          R-1:0][DATA_W_MAX-1:0] o_fn_rom_rdata
);

  // MEMORY AND ROM SIDE
  // The macros sit inside the layout top, so the harness memories see no
  // traffic and their read data is not used. The build has no ROM.
  assign o_mem_ce = '0;
  assign o_mem_we = '0;
  assign o_mem_addr = '0;
  assign o_mem_wdata = '0;
  assign o_mem_wmask = '0;
  assign o_mem_ecc_bypass = '0;
  assign o_mem_repair = '0;
  assign o_rom_ce = '0;
  assign o_rom_addr = '0;
  assign o_rom_test_mode = '0;
  assign o_fn_rom_rdata = '0;

  // Inputs of the harness that the layout top does not have
  logic unused_inputs;

  assign unused_inputs = ^{i_mem_rdata, i_fn_wmask, i_rom_rdata, i_fn_rom_ce, i_fn_rom_addr};

  cmb_pnr_top u_pnr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_por_n       (i_por_n),
      .i_tck         (i_tck),
      .i_tms         (i_tms),
      .i_tdi         (i_tdi),
      .i_trst_n      (i_trst_n),
      .o_tdo         (o_tdo),
      .o_tdo_en      (o_tdo_en),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .o_irq         (o_irq),
      .o_busy        (o_busy),
      .o_done        (o_done),
      .o_fail        (o_fail),
      .o_repair_valid(o_repair_valid),
      .o_fuse_addr   (o_fuse_addr),
      .o_fuse_sense  (o_fuse_sense),
      .i_fuse_rdata  (i_fuse_rdata),
      .o_fuse_pgm    (o_fuse_pgm),
      .o_fuse_bit    (o_fuse_bit),
      .i_fn_ce       (i_fn_ce),
      .i_fn_we       (i_fn_we),
      .i_fn_addr     (i_fn_addr),
      .i_fn_wdata    (i_fn_wdata),
      .o_fn_rdata    (o_fn_rdata),
      .o_test_mode   (o_test_mode)
  );

  // BUILD FACTS FOR THE HARNESS
  export "DPI-C" function cmb_tb_num_inst;
  export "DPI-C" function cmb_tb_num_rom;
  export "DPI-C" function cmb_tb_options;
  export "DPI-C" function cmb_tb_fabric_lat;
  export "DPI-C" function cmb_tb_inst_field;
  export "DPI-C" function cmb_tb_inst_col_map;
  export "DPI-C" function cmb_tb_inst_bit_map;
  export "DPI-C" function cmb_tb_rom_field;

  function automatic int cmb_tb_num_inst();
    return int'(N);
  endfunction

  function automatic int cmb_tb_num_rom();
    return int'(R);
  endfunction

  function automatic int cmb_tb_options();
    return {28'd0, HAS_APB, HAS_ROM, HAS_DIAG, HAS_REPAIR};
  endfunction

  function automatic int cmb_tb_fabric_lat();
    return int'(fabric_levels(N));
  endfunction

  // Field codes follow the order of inst_cfg_t
  function automatic int cmb_tb_inst_field(input int inst, input int field);
    inst_cfg_t cfg;
    if (inst < 0 || inst >= int'(N)) return -1;
    cfg = cmb_cfg_pkg::INST[inst];
    case (field)
      0: return int'(cfg.depth);
      1: return int'(cfg.banks);
      2: return int'(cfg.rows);
      3: return int'(cfg.colmux);
      4: return int'(cfg.width);
      5: return int'(cfg.read_lat);
      6: return int'(cfg.ecc);
      7: return int'(cfg.byte_write);
      8: return int'(cfg.spare_rows);
      9: return int'(cfg.spare_cols);
      10: return int'(cfg.weight);
      default: return -1;
    endcase
  endfunction

  function automatic int cmb_tb_inst_col_map(input int inst, input int col);
    if (inst < 0 || inst >= int'(N) || col < 0 || col >= int'(MAX_COLMUX)) return -1;
    return int'(cmb_cfg_pkg::INST[inst].col_map[col]);
  endfunction

  function automatic int cmb_tb_inst_bit_map(input int inst, input int bit_index);
    if (inst < 0 || inst >= int'(N) || bit_index < 0 || bit_index >= int'(DATA_W_MAX)) return -1;
    return int'(cmb_cfg_pkg::INST[inst].bit_map[bit_index]);
  endfunction

  function automatic int cmb_tb_rom_field(input int rom, input int field);
    rom_cfg_t cfg;
    if (rom < 0 || rom >= int'(R)) return -1;
    cfg = cmb_cfg_pkg::ROM[rom];
    case (field)
      0: return int'(cfg.depth);
      1: return int'(cfg.width);
      2: return int'(cfg.read_lat);
      default: return -1;
    endcase
  endfunction

endmodule
