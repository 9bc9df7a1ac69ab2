// =============================================================================
// fakeram7_256x256.sv : simulation model of the 256x256 SRAM macro
// =============================================================================

module fakeram7_256x256 (
    input  logic         clk,
    output logic [255:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    input  logic         we_in,
    input  logic         ce_in
);

  logic [255:0] mem[256];

  // write
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // registered read, held until the next read
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
