// Path rule of one dispatch request

module bpsw_plsel_rule
  import bpsw_pkg::*;
  import bpsw_plsel_pkg::*;
(
    // The egress port and VC are used by the caller
    /* verilator lint_off UNUSEDSIGNAL */
    input ps_req_t i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_valid,
    input logic i_remote,
    input stream_t i_stream,
    input logic [CNT_W-1:0] i_local_cnt,

    // Wait of this stream, and a free slot for a new one
    input logic i_wait_hit,
    // The caller has matched the stream of the wait
    /* verilator lint_off UNUSEDSIGNAL */
    input wait_t i_wait,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [WAIT_SLOT_W-1:0] i_wait_slot,
    input logic i_free_valid,
    input logic [WAIT_SLOT_W-1:0] i_free_slot,

    input logic [FLOW_CNT_W-1:0] i_flow_cnt,
    input logic [PLANE_W-1:0] i_flow_plane,
    input logic [PLANE_W-1:0] i_best_plane,
    input logic i_best_better,
    input logic i_free_any,
    input logic i_shared,
    input logic i_no_room,
    input logic i_chained,

    // Allowed by the rule, before the room and conflict checks
    output logic o_ready,
    output logic o_grant,
    output logic [PLANE_W-1:0] o_plane,
    output logic o_ack_req,
    output ack_tag_t o_tag,
    output stream_wr_t o_stream_wr,
    output flow_wr_t o_flow_wr
);

  logic is_p;
  logic ro_p;
  logic ido_p;
  logic plain_p;
  logic ordered;
  logic waiter;
  logic other_waits;
  logic other_counting;
  logic reached;
  logic offs_zero;
  logic idle;
  logic drain;
  logic pinned;
  logic go;
  logic on_bound;
  logic rebind;
  logic [PLANE_W-1:0] plane;
  logic [CNT_W-1:0] in_flight;

  always_comb begin
    is_p = i_req.cls == CLS_P;
    ro_p = is_p && i_req.ro;
    ido_p = is_p && i_req.ido && !i_req.ro;
    plain_p = is_p && !i_req.ro && !i_req.ido;
    ordered = !is_p && !i_req.pass_p;
    waiter = i_wait_hit && i_wait.desc == i_req.desc;
    other_waits = i_wait_hit && !waiter;

    // A wait whose acks are all in holds off no other entry of its stream. Its
    // entry may then be refused for egress credit for thousands of cycles.
    other_counting = other_waits && i_wait.rem != '0;

    // A waiting entry counts down its own acks; a new one needs none in flight
    in_flight = i_remote ? i_stream.bound : i_local_cnt;
    reached = waiter ? i_wait.rem == '0 : in_flight == '0;
    offs_zero = i_stream.off_ro == '0 && i_stream.off_ido == '0;
    // A waiter whose own count is in may rebind, or it would stay held
    // behind a shared plane for as long as the plane's holder dispatches
    idle = i_stream.bound == '0 && (!i_wait_hit || (waiter && i_wait.rem == '0));
    pinned = i_flow_cnt != '0;

    // Hold a stream of plain P that shares its plane while a plane is free,
    // until it is idle, so that it can rebind. Whether a free plane is left
    // for this request after the other choosers of its row is not asked,
    // because that count would put the choice of every port in front of the
    // ready flag and the conflict settling.
    drain = plain_p && i_remote && i_shared && i_free_any && !idle;

    // Apply the table of waits and planes
    go = 1'b1;
    rebind = 1'b0;
    plane = i_best_plane;
    if (!i_remote) begin
      go = !ordered || (reached && !other_counting);
      plane = '0;
    end else if (ro_p) begin
      if (other_waits) plane = i_stream.plane;
    end else if (plain_p) begin
      go = offs_zero && !drain;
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
      go = !ordered || (reached && !other_counting && offs_zero);
      if (i_req.cls == CLS_CPL && pinned) plane = i_flow_plane;
    end

    on_bound = i_remote && is_p && (plane == i_stream.plane || rebind);
    o_ready  = i_valid && go && !(is_p && i_chained);
    o_plane  = plane;
  end

  // Keep the grant and the table changes out of the block above, because the
  // conflict check reads o_ready and would otherwise close a loop through i_no_room
  assign o_grant = o_ready && !i_no_room;

  always_comb begin
    // Local P are acked by the leaf when it grants their start cells
    o_ack_req = i_remote ? i_req.cls != CLS_NP : is_p;
    o_tag = '0;
    o_tag.on_bound = on_bound || (!i_remote && is_p);
    if (i_remote) begin
      o_tag.off_ro   = ro_p && !on_bound;
      o_tag.off_ido  = ido_p && !on_bound;
      o_tag.flow_vld = ido_p || i_req.cls == CLS_CPL;
      o_tag.flow_idx = i_req.flow_idx;
    end

    // Stream table change
    o_stream_wr = '0;
    o_stream_wr.valid = i_valid;
    o_stream_wr.inc_bound = o_grant && i_remote && o_tag.on_bound;
    o_stream_wr.inc_ro = o_grant && o_tag.off_ro;
    o_stream_wr.inc_ido = o_grant && o_tag.off_ido;
    o_stream_wr.inc_local = o_grant && !i_remote && is_p;
    o_stream_wr.rebind = o_grant && rebind;
    o_stream_wr.plane = plane;
    // A refused P may follow an older P that was refused before it was sent,
    // so its count of P ahead would miss that one and it must not wait
    o_stream_wr.set_wait = i_valid && !go && !drain && !i_wait_hit && i_free_valid
        && !(is_p && i_chained)
        && (i_remote ? (plain_p || ido_p || ordered) : ordered);
    o_stream_wr.set_slot = i_free_slot;
    o_stream_wr.wait_desc = i_req.desc;
    o_stream_wr.rem = in_flight;
    o_stream_wr.clr_wait = o_grant && waiter;
    o_stream_wr.clr_slot = i_wait_slot;
    o_stream_wr.ordered_release = o_grant && ordered;

    o_flow_wr.valid = o_grant && o_tag.flow_vld;
    o_flow_wr.plane = plane;
    o_flow_wr.idx = i_req.flow_idx;
  end

`ifndef SYNTHESIS
  // Check the rule for every input
  always_comb begin
    if (o_grant) begin
      a_grant_allowed : assert (go && i_valid && !i_no_room);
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
