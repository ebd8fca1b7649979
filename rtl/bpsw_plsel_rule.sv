// Path rule of one dispatch request

module bpsw_plsel_rule
  import bpsw_pkg::*;
  import bpsw_plsel_pkg::*;
#(
    parameter int PORTS_PER_LEAF = 8
) (
    // The egress VC and length are used by the caller
    /* verilator lint_off UNUSEDSIGNAL */
    input ps_req_t i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_valid,
    input logic i_remote,
    input stream_t i_stream,
    input logic [FLOW_CNT_W-1:0] i_flow_cnt,
    input logic [PLANE_W-1:0] i_flow_plane,
    input logic [PLANE_W-1:0] i_best_plane,
    input logic i_best_better,
    input logic i_no_room,

    // NP reservation
    output logic o_rsv_valid,
    output logic [LEAF_OUT_W-1:0] o_rsv_out,
    input logic i_rsv_grant,

    output logic o_grant,
    output logic [PLANE_W-1:0] o_plane,
    output logic o_ack_req,
    output ack_tag_t o_tag,
    output stream_wr_t o_stream_wr,
    output flow_wr_t o_flow_wr
);

  localparam int LOCAL_BITS = $clog2(PORTS_PER_LEAF);

  logic is_p;
  logic ro_p;
  logic ido_p;
  logic plain_p;
  logic ordered;
  logic waiter;
  logic other_waits;
  logic reached;
  logic offs_zero;
  logic idle;
  logic pinned;
  logic go;
  logic go_res;
  logic on_bound;
  logic rebind;
  logic [PLANE_W-1:0] plane;
  logic [BOUND_W-1:0] diff;

  always_comb begin
    is_p = i_req.cls == CLS_P;
    ro_p = is_p && i_req.ro;
    ido_p = is_p && i_req.ido && !i_req.ro;
    plain_p = is_p && !i_req.ro && !i_req.ido;
    ordered = !is_p && !i_req.pass_p;
    waiter = i_stream.wait_valid && i_stream.wait_desc == i_req.desc;
    other_waits = i_stream.wait_valid && !waiter;

    // Snapshot of a waiting entry, or the dispatch count for a new one
    diff = i_stream.acked - (waiter ? i_stream.snap : i_stream.sent);
    reached = (waiter && i_stream.reached) || !diff[BOUND_W-1];
    offs_zero = i_stream.off_ro == '0 && i_stream.off_ido == '0;
    idle = i_stream.acked == i_stream.sent && !i_stream.wait_valid;
    pinned = i_flow_cnt != '0;

    // Apply the table of waits and planes
    go = 1'b1;
    rebind = 1'b0;
    plane = i_best_plane;
    if (ro_p) begin
      if (other_waits) plane = i_stream.plane;
    end else if (plain_p) begin
      go = offs_zero;
      rebind = idle && i_best_better;
      if (!rebind) plane = i_stream.plane;
    end else if (ido_p) begin
      if (pinned) begin
        plane = i_flow_plane;
        go = i_stream.off_ro == '0 && (i_flow_plane == i_stream.plane || (reached && !other_waits));
      end else begin
        go = i_stream.off_ro == '0;
        if (!reached || other_waits) plane = i_stream.plane;
      end
    end else begin
      go = !ordered || (reached && offs_zero);
      if (i_req.cls == CLS_CPL && pinned) plane = i_flow_plane;
    end

    if (!i_remote) begin
      go = 1'b1;
      rebind = 1'b0;
      plane = '0;
    end
    on_bound = is_p && (plane == i_stream.plane || rebind);
    go_res = i_valid && go && !(i_remote && i_no_room);

    // Reserve the whole NP on its output
    o_rsv_valid = go_res && i_req.cls == CLS_NP;
    o_rsv_out = i_remote ? LEAF_OUT_W'(PORTS_PER_LEAF) + LEAF_OUT_W'(plane)
        : LEAF_OUT_W'(i_req.dst_port[LOCAL_BITS-1:0]);
    o_grant = go_res && (i_req.cls != CLS_NP || i_rsv_grant);

    o_plane = plane;
    o_ack_req = i_remote && i_req.cls != CLS_NP;
    o_tag = '0;
    if (i_remote) begin
      o_tag.on_bound = on_bound;
      o_tag.off_ro   = ro_p && !on_bound;
      o_tag.off_ido  = ido_p && !on_bound;
      o_tag.flow_vld = ido_p || i_req.cls == CLS_CPL;
      o_tag.flow_idx = i_req.flow_idx;
    end

    // Stream table change
    o_stream_wr = '0;
    o_stream_wr.valid = i_valid && i_remote;
    o_stream_wr.inc_bound = o_grant && o_tag.on_bound;
    o_stream_wr.inc_ro = o_grant && o_tag.off_ro;
    o_stream_wr.inc_ido = o_grant && o_tag.off_ido;
    o_stream_wr.set_wait = i_valid && !go && !i_stream.wait_valid && (plain_p || ido_p || ordered);
    o_stream_wr.wait_desc = i_req.desc;
    o_stream_wr.snap = i_stream.sent;
    o_stream_wr.clr_wait = o_grant && waiter;
    o_stream_wr.rebind = o_grant && rebind;
    o_stream_wr.plane = plane;
    o_stream_wr.ordered_release = o_grant && ordered;

    o_flow_wr.valid = o_grant && o_tag.flow_vld;
    o_flow_wr.plane = plane;
    o_flow_wr.idx = i_req.flow_idx;
  end

`ifndef SYNTHESIS
  // Check the rule for every input
  always_comb begin
    if (o_grant) begin
      a_grant_allowed : assert (go && i_valid);
    end
    if (o_grant && i_remote) begin
      a_plain_on_bound : assert (!plain_p || o_tag.on_bound);
      a_one_count : assert (32'(o_tag.on_bound) + 32'(o_tag.off_ro) + 32'(o_tag.off_ido) <= 1);
      a_no_off_bound_while_waiting : assert (!other_waits || !(o_tag.off_ro || o_tag.off_ido));
      a_pinned_plane : assert (!(o_tag.flow_vld && pinned) || plane == i_flow_plane);
    end
  end
`endif

endmodule
