// Stream table of one ingress port

module bpsw_plsel_stream
  import bpsw_pkg::*;
  import bpsw_plsel_pkg::*;
#(
    parameter int STREAMS = 48,
    parameter int INIT_PLANE = 0,
    localparam int STREAM_W = $clog2(STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read at choice
    input  logic    [STREAM_W-1:0] i_rd_idx,
    output stream_t                o_rd,

    // Dispatch decision
    input stream_wr_t                i_wr,
    input logic       [STREAM_W-1:0] i_wr_idx,

    // Acks of this port
    input logic     [ACK_SLOTS-1:0]               i_ack_valid,
    input logic     [ACK_SLOTS-1:0][STREAM_W-1:0] i_ack_idx,
    input ack_tag_t [ACK_SLOTS-1:0]               i_ack_tag
);

  stream_t tbl_r[STREAMS];

  assign o_rd = tbl_r[i_rd_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < STREAMS; e++) begin
        tbl_r[e] <= '0;
        tbl_r[e].plane <= PLANE_W'(INIT_PLANE);
      end
    end else begin
      for (int e = 0; e < STREAMS; e++) begin
        stream_t cur;
        stream_t upd;
        logic [1:0] ack_bound;
        logic [1:0] ack_ro;
        logic [1:0] ack_ido;
        logic [BOUND_W-1:0] diff;
        logic hit;
        cur = tbl_r[e];
        upd = cur;
        hit = i_wr.valid && i_wr_idx == STREAM_W'(e);
        ack_bound = '0;
        ack_ro = '0;
        ack_ido = '0;
        for (int a = 0; a < ACK_SLOTS; a++) begin
          if (i_ack_valid[a] && i_ack_idx[a] == STREAM_W'(e)) begin
            ack_bound = ack_bound + 2'(i_ack_tag[a].on_bound);
            ack_ro = ack_ro + 2'(i_ack_tag[a].off_ro);
            ack_ido = ack_ido + 2'(i_ack_tag[a].off_ido);
          end
        end

        // Count dispatches and acks as deltas
        upd.sent = cur.sent + BOUND_W'(hit && i_wr.inc_bound);
        upd.acked = cur.acked + BOUND_W'(ack_bound);
        upd.off_ro = cur.off_ro + OFF_W'(hit && i_wr.inc_ro) - OFF_W'(ack_ro);
        upd.off_ido = cur.off_ido + OFF_W'(hit && i_wr.inc_ido) - OFF_W'(ack_ido);

        // Latch the snapshot once the ack count has reached it
        diff = cur.acked - cur.snap;
        if (cur.wait_valid && !diff[BOUND_W-1]) upd.reached = 1'b1;

        // Start or end a wait, and rebind
        if (hit && i_wr.clr_wait) upd.wait_valid = 1'b0;
        if (hit && i_wr.set_wait) begin
          upd.wait_valid = 1'b1;
          upd.wait_desc = i_wr.wait_desc;
          upd.snap = i_wr.snap;
          upd.reached = 1'b0;
        end
        if (hit && i_wr.rebind) upd.plane = i_wr.plane;
        tbl_r[e] <= upd;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < STREAMS; e++) begin : g_check
    logic [1:0] ack_bound;
    logic [1:0] ack_ro;
    logic [1:0] ack_ido;
    logic [BOUND_W-1:0] in_flight;
    logic [BOUND_W-1:0] diff;
    logic hit;
    always_comb begin
      ack_bound = '0;
      ack_ro = '0;
      ack_ido = '0;
      for (int a = 0; a < ACK_SLOTS; a++) begin
        if (i_ack_valid[a] && i_ack_idx[a] == STREAM_W'(e)) begin
          ack_bound = ack_bound + 2'(i_ack_tag[a].on_bound);
          ack_ro = ack_ro + 2'(i_ack_tag[a].off_ro);
          ack_ido = ack_ido + 2'(i_ack_tag[a].off_ido);
        end
      end
      in_flight = tbl_r[e].sent - tbl_r[e].acked;
      diff = tbl_r[e].acked - tbl_r[e].snap;
      hit = i_wr.valid && i_wr_idx == STREAM_W'(e);
    end

    a_bound_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) BOUND_W'(ack_bound) <= in_flight);
    a_bound_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_flight < BOUND_W'(2 ** (BOUND_W - 1)));
    a_ro_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) OFF_W'(ack_ro) <= tbl_r[e].off_ro);
    a_ido_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) OFF_W'(ack_ido) <= tbl_r[e].off_ido);

    // An ordered NP or Cpl leaves only after every earlier P of its stream was acked
    a_release_after_acks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hit && i_wr.ordered_release
        |-> tbl_r[e].off_ro == '0 && tbl_r[e].off_ido == '0
            && ((tbl_r[e].wait_valid && tbl_r[e].wait_desc == i_wr.wait_desc)
                ? (tbl_r[e].reached || !diff[BOUND_W-1]) : in_flight == '0));

    // No P leaves the bound plane while an entry of the stream waits
    a_no_new_off_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hit && tbl_r[e].wait_valid && !i_wr.clr_wait |-> !i_wr.inc_ro && !i_wr.inc_ido);

    a_rebind_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hit && i_wr.rebind |-> in_flight == '0 && !tbl_r[e].wait_valid);
  end
`endif

endmodule
