// Behavioral one-port SRAM with the pins and read timing of an ASAP7 fakeram macro.
module cmb_fakeram #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 21,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [ WIDTH-1:0] memory      [DEPTH];

  // STUCK-AT FAULT
  // A run names the faulty macro by a fragment of its instance path, such as
  // +fakeram_stuck=g_mem[5] +stuck_addr=77 +stuck_bit=40 +stuck_value=1, so
  // the same plusargs reach the macro in the RTL and in the netlist.
  logic              stuck_en;
  logic [ADDR_W-1:0] stuck_addr;
  logic [ WIDTH-1:0] stuck_mask;
  logic              stuck_value;

  function automatic bit contains(input string text, input string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    string       fragment;
    int unsigned addr;
    int unsigned bit_index;
    int unsigned value;

    stuck_en    = 1'b0;
    stuck_addr  = '0;
    stuck_mask  = '0;
    stuck_value = 1'b0;
    if ($value$plusargs("fakeram_stuck=%s", fragment) && contains($sformatf("%m"), fragment)) begin
      addr = 0;
      bit_index = 0;
      value = 0;
      void'($value$plusargs("stuck_addr=%d", addr));
      void'($value$plusargs("stuck_bit=%d", bit_index));
      void'($value$plusargs("stuck_value=%d", value));
      if (addr >= DEPTH || bit_index >= WIDTH) begin
        $fatal(1, "%m: stuck-at cell %0d:%0d is outside %0d x %0d", addr, bit_index, DEPTH, WIDTH);
      end
      stuck_en = 1'b1;
      stuck_addr = ADDR_W'(addr);
      stuck_mask = WIDTH'(1) << bit_index;
      stuck_value = value != 0;
      $display("%m: stuck-at-%0d at word %0d bit %0d", stuck_value, addr, bit_index);
    end
  end

  function automatic logic [WIDTH-1:0] read_word(input logic [ADDR_W-1:0] addr);
    logic [WIDTH-1:0] word;
    word = memory[addr];
    if (stuck_en && addr == stuck_addr) begin
      word = (word & ~stuck_mask) | (stuck_value ? stuck_mask : '0);
    end
    return word;
  endfunction

  // INPUT SAMPLING
  // The pins are sampled at the falling edge and the access happens at the
  // rising edge. In a zero-delay gate-level run the cell flops that drive the
  // pins change in the same time step as the rising edge, and Verilator and
  // Icarus can update them before this model reads its pins.
  logic              ce_q;
  logic              we_q;
  logic [ADDR_W-1:0] addr_q;
  logic [ WIDTH-1:0] wdata_q;

  always_ff @(negedge i_clk) begin
    ce_q    <= i_ce;
    we_q    <= i_we;
    addr_q  <= i_addr;
    wdata_q <= i_wdata;
  end

  // ACCESS
  // The read port changes only on a clocked read. An unknown control or
  // address pin makes the read data unknown and, where a write may happen,
  // the words it may reach, so a gate-level run cannot pass on X.
  always_ff @(posedge i_clk) begin
    if ($isunknown(ce_q) || (ce_q && $isunknown({we_q, addr_q}))) begin
      o_rdata <= 'x;
      if (we_q !== 1'b0) begin
        if ($isunknown(addr_q)) begin
          for (int unsigned a = 0; a < DEPTH; a++) memory[a] <= 'x;
        end else begin
          memory[addr_q] <= 'x;
        end
      end
    end else if (ce_q && we_q) begin
      memory[addr_q] <= wdata_q;
    end else if (ce_q) begin
      o_rdata <= read_word(addr_q);
    end
  end

endmodule
