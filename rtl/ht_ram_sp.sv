module ht_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam bit USE_MACRO = DEPTH * WIDTH > 4096;
  localparam bit FITS_256X32 = DEPTH <= 256 && WIDTH <= 32;
  localparam bit FITS_256X128 = DEPTH <= 256 && WIDTH <= 128;

  // stop here rather than fall back to flops, because the flow refuses arrays over 4,096 bits
  if (USE_MACRO && !FITS_256X32 && !FITS_256X128) begin : g_no_macro
    $fatal(1, "ht_ram_sp: no macro holds %0d x %0d bits", DEPTH, WIDTH);
  end

  // macros in synthesis only, behavioural array in simulation
`ifdef SYNTHESIS
  localparam bit MAP_MACRO = USE_MACRO;
`else
  localparam bit MAP_MACRO = 1'b0;
`endif

  if (MAP_MACRO && FITS_256X32) begin : g_ram_256x32
    logic [31:0] rdata;

    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(8'(i_addr)),
        .wd_in  (32'(i_wdata)),
        .rd_out (rdata)
    );

    assign o_rdata = rdata[WIDTH-1:0];
  end else if (MAP_MACRO && FITS_256X128) begin : g_ram_256x128
    logic [127:0] rdata;

    fakeram_256x128 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(8'(i_addr)),
        .wd_in  (128'(i_wdata)),
        .rd_out (rdata)
    );

    assign o_rdata = rdata[WIDTH-1:0];
  end else begin : g_ram_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem[i_addr] <= i_wdata;
        else rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && 2 ** ADDR_W == DEPTH)
    else $fatal(1, "ht_ram_sp depth must be a power of two");
  end

  // a write is always enabled, and read data changes only on a read as in the macros
  assert property (@(posedge i_clk) i_we |-> i_en);
  assert property (@(posedge i_clk) !(i_en && !i_we) |=> $stable(o_rdata));
`endif

endmodule
