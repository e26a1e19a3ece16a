// behaves as the flop model of ht_ram_sp: read data changes only on a read
module fakeram_256x128 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  7:0] addr_in,
    input      [127:0] wd_in,
    output reg [127:0] rd_out
);

  reg [127:0] mem[0:255];
  integer i;

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      // unknown control spoils the read data, and every word if a write is possible
      rd_out <= 128'bx;
      if (we_in !== 1'b0) begin
        for (i = 0; i < 256; i = i + 1) mem[i] <= 128'bx;
      end
    end
  end

endmodule
