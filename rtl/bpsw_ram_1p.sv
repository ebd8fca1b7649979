// Single-port RAM wrapper

module bpsw_ram_1p #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef BPSW_ASAP7
  // Stack 64-row macros; the read mux follows the registered row select
  localparam int MACRO_ROWS = 64;
  localparam int NUM_MACROS = DEPTH / MACRO_ROWS;
  localparam int SEL_W = (NUM_MACROS > 1) ? $clog2(NUM_MACROS) : 1;

  // Stop elaboration on a shape the macro cannot build
  if (WIDTH != 256 || DEPTH % MACRO_ROWS != 0 || NUM_MACROS < 1) begin : g_bad_shape
    $error("bpsw_ram_1p: %0d x %0d has no fakeram7_64x256 mapping", DEPTH, WIDTH);
  end

  if (NUM_MACROS == 1) begin : g_single
    fakeram7_64x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else begin : g_stack
    logic [NUM_MACROS-1:0][WIDTH-1:0] macro_rdata;
    logic [SEL_W-1:0] sel_r;

    for (genvar m = 0; m < NUM_MACROS; m++) begin : g_macro
      logic macro_en;
      assign macro_en = i_en && i_addr[ADDR_W-1:6] == (ADDR_W - 6)'(m);
      fakeram7_64x256 u_macro (
          .clk    (i_clk),
          .ce_in  (macro_en),
          .we_in  (i_we),
          .addr_in(i_addr[5:0]),
          .wd_in  (i_wdata),
          .rd_out (macro_rdata[m])
      );
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) sel_r <= SEL_W'(i_addr >> 6);
    end

    assign o_rdata = macro_rdata[sel_r];
  end
`else
  // Behavioral model: one access a cycle, read data registered
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem[i_addr] <= i_wdata;
      else rdata_r <= mem[i_addr];
    end
  end

  assign o_rdata = rdata_r;
`endif

endmodule
