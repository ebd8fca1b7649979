// Ordering queue internal types

package bpsw_ordq_pkg;

  import bpsw_pkg::*;

  // Window of the oldest entries of one queue
  localparam int WIN_W = $clog2(SCHED_WINDOW);
  localparam int QUEUES = NUM_VCS * NUM_CLASSES;
  localparam int QUEUE_W = $clog2(QUEUES);
  localparam int TC_W = $clog2(NUM_TCS);

  // Class and relaxation in one code. NP and Cpl keep only whether they may
  // pass P, because plane selection and the queues use nothing else of them.
  typedef enum logic [2:0] {
    ORD_P        = 3'd0,
    ORD_P_RO     = 3'd1,
    ORD_P_IDO    = 3'd2,
    ORD_P_RO_IDO = 3'd3,
    ORD_NP       = 3'd4,
    ORD_NP_PASS  = 3'd5,
    ORD_CPL      = 3'd6,
    ORD_CPL_PASS = 3'd7
  } ord_code_e;

  // Descriptor entry, written at enqueue; the two P-ahead counts sit beside it
  typedef struct packed {
    buf_ptr_t head;
    logic [CELL_CNT_W-1:0] cells;
    logic [PORT_W-1:0] dst_port;
    logic dst_vc;
    ord_code_e code;
    logic [FLOW_IDX_W-1:0] flow_idx;
    logic [SEQ_W-1:0] seq;
    disp_e disp;
    logic inj;
    logic cfg_t0;
    logic [LINK_GEN_W-1:0] link_gen;
  } ord_entry_t;

  // Descriptor fields the scheduler compares
  typedef struct packed {
    logic [PORT_W-1:0] dst_port;
    logic dst_vc;
    ord_code_e code;
    logic [FLOW_IDX_W-1:0] flow_idx;
    disp_e disp;
  } oq_key_t;

  typedef struct packed {
    logic [DESC_IDX_W-1:0] idx;
    logic [SEQ_W-1:0] seq;
    oq_key_t key;
    logic retry;
    logic pending;
  } oq_slot_t;

  // Each function reads only some fields of its argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ord_code_e code_of(desc_t desc);
    case (desc.cls)
      CLS_P:   return ord_code_e'({1'b0, desc.ido, desc.ro});
      CLS_NP:  return desc.pass_p ? ORD_NP_PASS : ORD_NP;
      default: return desc.pass_p ? ORD_CPL_PASS : ORD_CPL;
    endcase
  endfunction

  function automatic logic code_ro(ord_code_e code);
    return code == ORD_P_RO || code == ORD_P_RO_IDO;
  endfunction

  function automatic logic code_ido(ord_code_e code);
    return code == ORD_P_IDO || code == ORD_P_RO_IDO;
  endfunction

  function automatic logic code_pass_p(ord_code_e code);
    return code == ORD_NP_PASS || code == ORD_CPL_PASS;
  endfunction

  function automatic ord_entry_t entry_of(desc_t desc, logic [SEQ_W-1:0] seq);
    ord_entry_t entry;
    entry.head = desc.head;
    entry.cells = desc.cells;
    entry.dst_port = desc.dst_port;
    entry.dst_vc = desc.dst_vc;
    entry.code = code_of(desc);
    entry.flow_idx = desc.flow_idx;
    entry.seq = seq;
    entry.disp = desc.disp;
    entry.inj = desc.inj;
    entry.cfg_t0 = desc.cfg_t0;
    entry.link_gen = desc.link_gen;
    return entry;
  endfunction

  function automatic oq_key_t key_of(ord_entry_t entry);
    oq_key_t key;
    key.dst_port = entry.dst_port;
    key.dst_vc = entry.dst_vc;
    key.code = entry.code;
    key.flow_idx = entry.flow_idx;
    key.disp = entry.disp;
    return key;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
