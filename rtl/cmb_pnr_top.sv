// Layout top of the pnr build: the block with its eight ASAP7 fakeram macros.
module cmb_pnr_top
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_por_n,

    // TAP
    input  logic i_tck,
    input  logic i_tms,
    input  logic i_tdi,
    input  logic i_trst_n,
    output logic o_tdo,
    output logic o_tdo_en,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [          11:0] i_paddr,
    input  logic [REG_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [REG_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Status
    output logic o_irq,
    output logic o_busy,
    output logic o_done,
    output logic o_fail,
    output logic o_repair_valid,

    // Fuse macro
    output logic [FUSE_ADDR_W-1:0] o_fuse_addr,
    output logic                   o_fuse_sense,
    input  logic [FUSE_WORD_W-1:0] i_fuse_rdata,
    output logic                   o_fuse_pgm,
    output logic [ FUSE_BIT_W-1:0] o_fuse_bit,

    // Functional SRAM ports
    input  logic [NUM_INST-1:0]                 i_fn_ce,
    input  logic [NUM_INST-1:0]                 i_fn_we,
    input  logic [NUM_INST-1:0][ADDR_W_MAX-1:0] i_fn_addr,
    input  logic [NUM_INST-1:0][DATA_W_MAX-1:0] i_fn_wdata,
    output logic [NUM_INST-1:0][DATA_W_MAX-1:0] o_fn_rdata,
    output logic [NUM_INST-1:0]                 o_test_mode
);

  // MEMORY SIDE
  logic         [NUM_INST-1:0]                 mem_ce;
  logic         [NUM_INST-1:0]                 mem_we;
  logic         [NUM_INST-1:0][ADDR_W_MAX-1:0] mem_addr;
  logic         [NUM_INST-1:0][DATA_W_MAX-1:0] mem_wdata;
  logic         [NUM_INST-1:0][DATA_W_MAX-1:0] mem_rdata;
  logic         [NUM_INST-1:0][DATA_W_MAX-1:0] mem_wmask_unused;
  logic         [NUM_INST-1:0]                 mem_ecc_bypass_unused;
  repair_word_t [NUM_INST-1:0]                 mem_repair_unused;

  // The macros have no write mask, and the build has no byte-write instance.
  logic         [NUM_INST-1:0][DATA_W_MAX-1:0] fn_wmask;

  assign fn_wmask = '1;

  // ROM PORTS
  // The build has no ROM, so its ports are tied off.
  logic [0:0]                 rom_ce_unused;
  logic [0:0][ADDR_W_MAX-1:0] rom_addr_unused;
  logic [0:0]                 rom_test_mode_unused;
  logic [0:0][DATA_W_MAX-1:0] fn_rom_rdata_unused;

  cmb_top u_top (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_por_n         (i_por_n),
      .i_tck           (i_tck),
      .i_tms           (i_tms),
      .i_tdi           (i_tdi),
      .i_trst_n        (i_trst_n),
      .o_tdo           (o_tdo),
      .o_tdo_en        (o_tdo_en),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_irq           (o_irq),
      .o_busy          (o_busy),
      .o_done          (o_done),
      .o_fail          (o_fail),
      .o_repair_valid  (o_repair_valid),
      .o_fuse_addr     (o_fuse_addr),
      .o_fuse_sense    (o_fuse_sense),
      .i_fuse_rdata    (i_fuse_rdata),
      .o_fuse_pgm      (o_fuse_pgm),
      .o_fuse_bit      (o_fuse_bit),
      .o_mem_ce        (mem_ce),
      .o_mem_we        (mem_we),
      .o_mem_addr      (mem_addr),
      .o_mem_wdata     (mem_wdata),
      .o_mem_wmask     (mem_wmask_unused),
      .o_mem_ecc_bypass(mem_ecc_bypass_unused),
      .i_mem_rdata     (mem_rdata),
      .o_mem_repair    (mem_repair_unused),
      .o_test_mode     (o_test_mode),
      .i_fn_ce         (i_fn_ce),
      .i_fn_we         (i_fn_we),
      .i_fn_addr       (i_fn_addr),
      .i_fn_wdata      (i_fn_wdata),
      .i_fn_wmask      (fn_wmask),
      .o_fn_rdata      (o_fn_rdata),
      .o_rom_ce        (rom_ce_unused),
      .o_rom_addr      (rom_addr_unused),
      .i_rom_rdata     ('0),
      .o_rom_test_mode (rom_test_mode_unused),
      .i_fn_rom_ce     ('0),
      .i_fn_rom_addr   ('0),
      .o_fn_rom_rdata  (fn_rom_rdata_unused)
  );

  // MACROS
  // One macro per instance, chosen by the instance's shape. Read data above the
  // macro's width is 0.
  for (genvar i = 0; i < NUM_INST; i++) begin : g_mem
    localparam int unsigned DEPTH = int'(cmb_cfg_pkg::INST[i].depth);
    localparam int unsigned WIDTH = int'(cmb_cfg_pkg::INST[i].width);
    localparam int unsigned AW = $clog2(DEPTH);

    logic [WIDTH-1:0] rdata;

    assign mem_rdata[i] = DATA_W_MAX'(rdata);

    if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
      fakeram7_256x32 u_ram (
          .clk    (i_clk),
          .ce_in  (mem_ce[i]),
          .we_in  (mem_we[i]),
          .addr_in(mem_addr[i][AW-1:0]),
          .wd_in  (mem_wdata[i][WIDTH-1:0]),
          .rd_out (rdata)
      );
    end else if (DEPTH == 64 && WIDTH == 21) begin : g_64x21
      fakeram7_64x21 u_ram (
          .clk    (i_clk),
          .ce_in  (mem_ce[i]),
          .we_in  (mem_we[i]),
          .addr_in(mem_addr[i][AW-1:0]),
          .wd_in  (mem_wdata[i][WIDTH-1:0]),
          .rd_out (rdata)
      );
    end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
      fakeram7_128x64 u_ram (
          .clk    (i_clk),
          .ce_in  (mem_ce[i]),
          .we_in  (mem_we[i]),
          .addr_in(mem_addr[i][AW-1:0]),
          .wd_in  (mem_wdata[i][WIDTH-1:0]),
          .rd_out (rdata)
      );
    end else begin : g_2048x39
      fakeram7_2048x39 u_ram (
          .clk    (i_clk),
          .ce_in  (mem_ce[i]),
          .we_in  (mem_we[i]),
          .addr_in(mem_addr[i][AW-1:0]),
          .wd_in  (mem_wdata[i][WIDTH-1:0]),
          .rd_out (rdata)
      );
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      a_macro_shape :
      assert ((cmb_cfg_pkg::INST[i].depth == 256 && cmb_cfg_pkg::INST[i].width == 32) ||
              (cmb_cfg_pkg::INST[i].depth == 64 && cmb_cfg_pkg::INST[i].width == 21) ||
              (cmb_cfg_pkg::INST[i].depth == 128 && cmb_cfg_pkg::INST[i].width == 64) ||
              (cmb_cfg_pkg::INST[i].depth == 2048 && cmb_cfg_pkg::INST[i].width == 39))
      else $fatal(1, "instance %0d has no fakeram macro of its shape", i);
      a_no_spares :
      assert (cmb_cfg_pkg::INST[i].spare_rows == 0 && cmb_cfg_pkg::INST[i].spare_cols == 0)
      else $fatal(1, "instance %0d has spares, but the macros have none", i);
    end
  end
`endif

endmodule
