// Behavioral SRAM for the wrapper testbench, with read latency, ECC and stuck-at faults.
module cmb_wrap_tb_mem #(
    parameter int WIDTH = 32,
    parameter int AW = 10,
    parameter int ROWS = 256,
    parameter int ROW_W = 8,
    parameter int COL_W = 2,
    parameter int READ_LAT = 1,
    parameter bit ECC = 1'b0
) (
    input  logic         i_clk,
    input  logic         i_ce,
    input  logic         i_we,
    input  logic [ 15:0] i_addr,
    input  logic [143:0] i_wdata,
    input  logic [143:0] i_wmask,
    input  logic         i_ecc_bypass,
    output logic [143:0] o_rdata
);

  localparam int WORDS = 1 << AW;

  logic [143:0] mem[WORDS];
  logic [143:0] stuck_mask[int];
  logic [143:0] stuck_value[int];
  bit garbage;
  int range_errors;

  logic [143:0] width_mask;
  logic [143:0] rd_data[READ_LAT];
  logic rd_valid[READ_LAT];

  initial begin
    width_mask = '0;
    for (int b = 0; b < WIDTH; b++) width_mask[b] = 1'b1;
    garbage = 1'b0;
    range_errors = 0;
  end

  // FAULTS
  function automatic void add_stuck(input int addr, input int bit_idx, input bit value);
    logic [143:0] mask;
    logic [143:0] val;
    mask = stuck_mask.exists(addr) ? stuck_mask[addr] : '0;
    val = stuck_value.exists(addr) ? stuck_value[addr] : '0;
    mask[bit_idx] = 1'b1;
    val[bit_idx] = value;
    stuck_mask[addr] = mask;
    stuck_value[addr] = val;
  endfunction

  function automatic void set_garbage(input bit on);
    garbage = on;
  endfunction

  function automatic void clear_faults();
    stuck_mask.delete();
    stuck_value.delete();
    garbage = 1'b0;
  endfunction

  // Stored word as the array returns it before any correction
  function automatic logic [143:0] raw_word(input int addr, input logic [143:0] stored);
    logic [143:0] word;
    word = stored;
    if (stuck_mask.exists(addr))
      word = (word & ~stuck_mask[addr]) | (stuck_value[addr] & stuck_mask[addr]);
    if (garbage) word = ~word;
    return word & width_mask;
  endfunction

  // Word seen at the port, corrected when ECC is on and not bypassed
  function automatic logic [143:0] read_word(input int addr, input logic [143:0] stored,
                                             input bit bypass);
    logic [143:0] word;
    word = raw_word(addr, stored);
    if (ECC && !bypass && ($countones((word ^ stored) & width_mask) <= 1))
      word = stored & width_mask;
    return word;
  endfunction

  // ARRAY AND READ PIPE
  always @(posedge i_clk) begin
    if (i_ce) begin
      if ((int'(i_addr) >= WORDS) || (((int'(i_addr) >> COL_W) & ((1 << ROW_W) - 1)) >= ROWS)) begin
        range_errors++;
        $display("memory: address %0h out of range", i_addr);
      end
    end
    rd_valid[0] <= i_ce && !i_we && (int'(i_addr) < WORDS);
    if (i_ce && !i_we && (int'(i_addr) < WORDS)) begin
      rd_data[0] <= read_word(int'(i_addr), mem[int'(i_addr)], i_ecc_bypass);
    end
    for (int i = 1; i < READ_LAT; i++) begin
      rd_valid[i] <= rd_valid[i-1];
      rd_data[i]  <= rd_data[i-1];
    end
    if (i_ce && i_we && (int'(i_addr) < WORDS)) begin
      mem[int'(i_addr)] <= (mem[int'(i_addr)] & ~i_wmask) | (i_wdata & i_wmask);
    end
  end

  // Bits above the width and idle cycles carry noise, so a compare that looks
  // at them or at the wrong cycle fails.
  always @(negedge i_clk) begin
    logic [159:0] bits;
    logic [143:0] noise;
    bits  = {$urandom, $urandom, $urandom, $urandom, $urandom};
    noise = bits[143:0];
    if (rd_valid[READ_LAT-1]) o_rdata <= (rd_data[READ_LAT-1] & width_mask) | (noise & ~width_mask);
    else o_rdata <= noise;
  end

endmodule
