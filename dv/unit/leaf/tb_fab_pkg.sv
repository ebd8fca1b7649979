// Fabric testbench helpers

package tb_fab_pkg;
  import bpsw_pkg::*;

  // Scramble a word
  function automatic logic [31:0] mix32(logic [31:0] x);
    logic [31:0] y;
    y = x ^ (x >> 16);
    y = y * 32'h7feb352d;
    y = y ^ (y >> 15);
    y = y * 32'h846ca68b;
    y = y ^ (y >> 16);
    return y;
  endfunction

  // Packet record kept by the scoreboard
  typedef struct {
    int len;
    ivc_t ivc;
    cell_sb_t sb;
    logic [DW_CNT_W-1:0] dw_cnt;
    logic nullify;
    int out_kind;  // 0: tx port, 1: uplink
    int out_index;
  } pkt_t;

  // Build cell idx of a packet; the id and index ride in the first two data words
  function automatic cell_t make_cell(int unsigned id, int idx, pkt_t p);
    cell_t c;
    c.sop = (idx == 0);
    c.eop = (idx == p.len - 1);
    c.ivc = p.ivc;
    c.dw_cnt = c.eop ? p.dw_cnt : DW_CNT_W'(8);
    c.nullify = c.eop ? p.nullify : 1'b0;
    // Fill the sideband of later cells with noise, it must not matter
    c.sb = c.sop ? p.sb : cell_sb_t'(mix32(id ^ (idx << 20)));
    c.data[31:0] = id;
    c.data[63:32] = idx;
    for (int w = 2; w < CELL_W / 32; w++) begin
      c.data[32*w+:32] = mix32(id * 32'd2654435761 + idx * 32'd40503 + w);
    end
    return c;
  endfunction

  // Count VC cells beyond the one reserved each
  function automatic int shared_used(int occ[NUM_IVCS]);
    int s;
    s = 0;
    for (int v = 0; v < NUM_IVCS; v++) begin
      if (occ[v] > 1) s += occ[v] - 1;
    end
    return s;
  endfunction

  // Sender rule of the ten-cell buffer: one cell reserved per VC, five per VC at most, and
  // a start only when the last start of its VC has left, because the buffer keeps one
  // sideband per VC. Due counts the cells of the VC still held up to that last start.
  function automatic bit can_send(int occ[NUM_IVCS], int due[NUM_IVCS], int v, bit sop);
    if (sop && due[v] != 0) return 0;
    if (occ[v] >= FAB_VC_MAX) return 0;
    if (occ[v] == 0) return 1;
    return shared_used(occ) < FAB_BUF_CELLS - NUM_IVCS;
  endfunction

endpackage
