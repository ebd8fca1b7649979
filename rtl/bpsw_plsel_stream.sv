// Stream table of one ingress port

module bpsw_plsel_stream
  import bpsw_pkg::*;
  import bpsw_plsel_pkg::*;
#(
    parameter int REMOTE_STREAMS = 48,
    parameter int LOCAL_STREAMS = 16,
    parameter int INIT_PLANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read at choice; both tables are read, and the caller picks
    /* verilator lint_off UNUSEDSIGNAL */
    input  stream_key_t             i_rd_key,
    /* verilator lint_on UNUSEDSIGNAL */
    output stream_t                 o_rd,
    output logic        [CNT_W-1:0] o_rd_local,

    // Waits, read in the decision cycle
    output wait_t [WAIT_SLOTS-1:0] o_wait,

    // Dispatch decision
    input stream_wr_t  i_wr,
    input stream_key_t i_wr_key,

    // Remote acks of this port
    input logic     [ACK_SLOTS-1:0]                   i_ack_valid,
    input logic     [ACK_SLOTS-1:0][STREAM_IDX_W-1:0] i_ack_idx,
    input ack_tag_t [ACK_SLOTS-1:0]                   i_ack_tag,

    // Local ack of this port, taken at the leaf's grant of a start cell
    input logic                    i_loc_ack_valid,
    input logic [STREAM_IDX_W-1:0] i_loc_ack_idx
);

  localparam int REMOTE_W = $clog2(REMOTE_STREAMS);
  localparam int LOCAL_IDX_W = $clog2(LOCAL_STREAMS);

  stream_t tbl_r[REMOTE_STREAMS];
  logic [CNT_W-1:0] loc_r[LOCAL_STREAMS];
  wait_t [WAIT_SLOTS-1:0] wait_r;

  // Bound-plane or local acks of one stream in this cycle
  function automatic logic [1:0] acks_of(stream_key_t key);
    logic [1:0] count;
    count = '0;
    if (key.is_local) begin
      count = 2'(i_loc_ack_valid && i_loc_ack_idx == key.idx);
    end else begin
      for (int a = 0; a < ACK_SLOTS; a++) begin
        if (i_ack_valid[a] && i_ack_idx[a] == key.idx && i_ack_tag[a].on_bound)
          count = count + 2'd1;
      end
    end
    return count;
  endfunction

  // Acks come back in dispatch order, so once the older P are all acked the
  // rest belong to younger P and leave the count at zero
  function automatic logic [CNT_W-1:0] count_down(logic [CNT_W-1:0] rem, logic [1:0] acks);
    return (rem > CNT_W'(acks)) ? rem - CNT_W'(acks) : '0;
  endfunction

  // Read the tables
  // A reduced build uses the low index bits only
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    o_rd = tbl_r[REMOTE_W'(i_rd_key.idx)];
    o_rd_local = loc_r[LOCAL_IDX_W'(i_rd_key.idx)];
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_wait = wait_r;

  // Update the remote streams
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < REMOTE_STREAMS; e++) begin
        tbl_r[e] <= '0;
        tbl_r[e].plane <= PLANE_W'(INIT_PLANE);
      end
    end else begin
      for (int e = 0; e < REMOTE_STREAMS; e++) begin
        stream_t upd;
        logic [1:0] ack_bound;
        logic [1:0] ack_ro;
        logic [1:0] ack_ido;
        logic hit;
        upd = tbl_r[e];
        hit = i_wr.valid && !i_wr_key.is_local && i_wr_key.idx == STREAM_IDX_W'(e);
        ack_bound = '0;
        ack_ro = '0;
        ack_ido = '0;
        for (int a = 0; a < ACK_SLOTS; a++) begin
          if (i_ack_valid[a] && i_ack_idx[a] == STREAM_IDX_W'(e)) begin
            ack_bound = ack_bound + 2'(i_ack_tag[a].on_bound);
            ack_ro = ack_ro + 2'(i_ack_tag[a].off_ro);
            ack_ido = ack_ido + 2'(i_ack_tag[a].off_ido);
          end
        end
        upd.bound   = upd.bound + CNT_W'(hit && i_wr.inc_bound) - CNT_W'(ack_bound);
        upd.off_ro  = upd.off_ro + CNT_W'(hit && i_wr.inc_ro) - CNT_W'(ack_ro);
        upd.off_ido = upd.off_ido + CNT_W'(hit && i_wr.inc_ido) - CNT_W'(ack_ido);
        if (hit && i_wr.rebind) upd.plane = i_wr.plane;
        tbl_r[e] <= upd;
      end
    end
  end

  // Update the local streams
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < LOCAL_STREAMS; e++) loc_r[e] <= '0;
    end else begin
      for (int e = 0; e < LOCAL_STREAMS; e++) begin
        logic hit;
        logic ack;
        hit = i_wr.valid && i_wr_key.is_local && i_wr_key.idx == STREAM_IDX_W'(e) && i_wr.inc_local;
        ack = i_loc_ack_valid && i_loc_ack_idx == STREAM_IDX_W'(e);
        loc_r[e] <= loc_r[e] + CNT_W'(hit) - CNT_W'(ack);
      end
    end
  end

  // Count down the waits, then end or start one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int w = 0; w < WAIT_SLOTS; w++) begin
        wait_t upd;
        upd = wait_r[w];
        if (upd.valid) upd.rem = count_down(upd.rem, acks_of(upd.key));
        if (i_wr.valid && i_wr.clr_wait && i_wr.clr_slot == WAIT_SLOT_W'(w)) upd.valid = 1'b0;

        // The snapshot was taken before this cycle's acks, so they count against it
        if (i_wr.valid && i_wr.set_wait && i_wr.set_slot == WAIT_SLOT_W'(w)) begin
          upd.valid = 1'b1;
          upd.key   = i_wr_key;
          upd.desc  = i_wr.wait_desc;
          upd.rem   = count_down(i_wr.rem, acks_of(i_wr_key));
        end
        wait_r[w] <= upd;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < REMOTE_STREAMS; e++) begin : g_check
    logic [1:0] ack_bound;
    logic [1:0] ack_ro;
    logic [1:0] ack_ido;
    logic hit;
    always_comb begin
      ack_bound = '0;
      ack_ro = '0;
      ack_ido = '0;
      for (int a = 0; a < ACK_SLOTS; a++) begin
        if (i_ack_valid[a] && i_ack_idx[a] == STREAM_IDX_W'(e)) begin
          ack_bound = ack_bound + 2'(i_ack_tag[a].on_bound);
          ack_ro = ack_ro + 2'(i_ack_tag[a].off_ro);
          ack_ido = ack_ido + 2'(i_ack_tag[a].off_ido);
        end
      end
      hit = i_wr.valid && !i_wr_key.is_local && i_wr_key.idx == STREAM_IDX_W'(e);
    end

    a_bound_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) CNT_W'(ack_bound) <= tbl_r[e].bound);
    a_bound_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hit && i_wr.inc_bound |-> tbl_r[e].bound != '1);
    a_ro_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) CNT_W'(ack_ro) <= tbl_r[e].off_ro);
    a_ido_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) CNT_W'(ack_ido) <= tbl_r[e].off_ido);

    // No P leaves the bound plane while an entry of the stream waits
    a_no_new_off_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hit && key_waits(
        i_wr_key
    ) && !i_wr.clr_wait |-> !i_wr.inc_ro && !i_wr.inc_ido);

    // A rebind may clear the stream's own wait, which then holds no count
    a_rebind_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hit && i_wr.rebind |-> tbl_r[e].bound == '0 && (!key_waits(
        i_wr_key
    ) || (i_wr.clr_wait && wait_r[i_wr.clr_slot].key == i_wr_key && wait_r[i_wr.clr_slot].rem == '0)));
  end

  for (genvar e = 0; e < LOCAL_STREAMS; e++) begin : g_local_check
    a_local_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_loc_ack_valid && i_loc_ack_idx == STREAM_IDX_W'(e) |-> loc_r[e] != '0);
  end

  for (genvar w = 0; w < WAIT_SLOTS; w++) begin : g_wait_check
    a_set_free_or_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr.valid && i_wr.set_wait && i_wr.set_slot == WAIT_SLOT_W'(w)
        |-> !wait_r[w].valid || wait_r[w].rem == '0);
  end

  // An ordered NP or Cpl leaves only after every earlier P of its stream was acked
  a_release_after_acks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr.valid && i_wr.ordered_release |-> (i_wr.clr_wait ? wait_r[i_wr.clr_slot].rem == '0
          : (i_wr_key.is_local ? loc_r[LOCAL_IDX_W'(i_wr_key.idx)] == '0
              : tbl_r[REMOTE_W'(i_wr_key.idx)].bound == '0))
      && (i_wr_key.is_local || (tbl_r[REMOTE_W'(i_wr_key.idx)].off_ro == '0
          && tbl_r[REMOTE_W'(i_wr_key.idx)].off_ido == '0)));

  function automatic logic key_waits(stream_key_t key);
    logic found;
    found = 1'b0;
    for (int w = 0; w < WAIT_SLOTS; w++) begin
      if (wait_r[w].valid && wait_r[w].key == key) found = 1'b1;
    end
    return found;
  endfunction
`endif

endmodule
