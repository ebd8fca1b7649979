// Two-port RAM wrapper, one read and one write port

module bpsw_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef BPSW_ASAP7
  if (DEPTH == 64) begin : g_deep
    // Place 64-bit register files side by side
    localparam int SLICE_W = 64;
    localparam int NUM_SLICES = WIDTH / SLICE_W;

    // Stop elaboration on a shape the register file cannot build
    if (WIDTH % SLICE_W != 0) begin : g_bad_shape
      $error("bpsw_ram_1r1w: %0d x %0d has no fakeregfile_64x64 mapping", DEPTH, WIDTH);
    end

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
      fakeregfile_64x64 u_slice (
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wmask_in ({SLICE_W{1'b1}}),
          .wdata_in (i_wdata[s*SLICE_W+:SLICE_W]),
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata[s*SLICE_W+:SLICE_W])
      );
    end
  end else if (DEPTH == 32) begin : g_shallow
    // Place 46-bit register files side by side and keep the last bits in flops, so the array
    // holds exactly DEPTH x WIDTH bits
    localparam int SLICE_W = 46;
    localparam int NUM_SLICES = WIDTH / SLICE_W;
    localparam int REST_W = WIDTH - NUM_SLICES * SLICE_W;

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
      fakeregfile_32x46 u_slice (
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wmask_in ({SLICE_W{1'b1}}),
          .wdata_in (i_wdata[s*SLICE_W+:SLICE_W]),
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata[s*SLICE_W+:SLICE_W])
      );
    end

    if (REST_W != 0) begin : g_rest
      logic [REST_W-1:0] rest_mem[DEPTH];
      logic [REST_W-1:0] rest_rdata_r;

      always_ff @(posedge i_clk) begin
        if (i_we) rest_mem[i_waddr] <= i_wdata[WIDTH-1-:REST_W];
      end

      always_ff @(posedge i_clk) begin
        if (i_re) rest_rdata_r <= rest_mem[i_raddr];
      end

      assign o_rdata[WIDTH-1-:REST_W] = rest_rdata_r;
    end
  end else begin : g_bad_depth
    $error("bpsw_ram_1r1w: %0d x %0d has no register file mapping", DEPTH, WIDTH);
  end
`else
  // Behavioral model: a read of the address written in the same cycle returns the old data
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_we) mem[i_waddr] <= i_wdata;
  end

  always_ff @(posedge i_clk) begin
    if (i_re) rdata_r <= mem[i_raddr];
  end

  assign o_rdata = rdata_r;
`endif

endmodule
