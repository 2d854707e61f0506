// Testbench transactions
package gk_txn_pkg;

  import gk_pkg::*;

  // Packet seen at s_axis or m_axis
  class gk_packet;
    byte unsigned data[$];
    bit [TU_FLOW_W-1:0] flow;
    bit [TU_SLICE_W-1:0] slice;
    bit [CLASS_W-1:0] cls;
    bit [TU_CTX_W-1:0] ctx;
    bit reorder_en;
    bit [LEN_W-1:0] length;
    // Raw tkeep of every beat, to build malformed frames
    bit [KEEP_W-1:0] keep[$];
    // Cycle numbers, counted from the first cycle with rst_ni high
    longint first_cycle;
    longint decision_cycle;
    longint last_cycle;
    // Cycle in which the first beat was first valid, egress only. It is earlier than
    // first_cycle when the beat waited for tready.
    longint valid_cycle;
    // First cycle of the unbroken run of tready high that ends with the first beat, egress only
    longint ready_since;
    // Stimulus bookkeeping
    int unsigned id;
    bit has_seq;
    bit [SEQ_W-1:0] seq;
    gk_drop_e expected_drop;
    // Admission or reorder timing may drop it, the model decides
    bit may_drop;
    string tag;

    function new();
      expected_drop = DROP_NONE;
    endfunction

    function bit [TUSER_IN_W-1:0] tuser_in();
      gk_tuser_in_t tu;
      tu.flow = flow;
      tu.slice = slice;
      tu.cls = cls;
      tu.ctx = ctx;
      tu.reorder_en = reorder_en;
      tu.length = length;
      return tu;
    endfunction

    function void set_tuser_in(bit [TUSER_IN_W-1:0] raw);
      gk_tuser_in_t tu;
      tu = raw;
      flow = tu.flow;
      slice = tu.slice;
      cls = tu.cls;
      ctx = tu.ctx;
      reorder_en = tu.reorder_en;
      length = tu.length;
    endfunction

    function void set_tuser_out(bit [TUSER_OUT_W-1:0] raw);
      gk_tuser_out_t tu;
      tu = raw;
      flow = tu.flow;
      slice = tu.slice;
      cls = tu.cls;
      length = tu.length;
    endfunction

    // Beats on the wire. With keep[] given, data holds 64 bytes for every beat.
    function int unsigned num_beats();
      if (keep.size() != 0) return keep.size();
      return (data.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    endfunction

    function gk_packet copy();
      gk_packet p;
      p = new();
      p.data = data;
      p.flow = flow;
      p.slice = slice;
      p.cls = cls;
      p.ctx = ctx;
      p.reorder_en = reorder_en;
      p.length = length;
      p.keep = keep;
      p.first_cycle = first_cycle;
      p.decision_cycle = decision_cycle;
      p.last_cycle = last_cycle;
      p.valid_cycle = valid_cycle;
      p.ready_since = ready_since;
      p.id = id;
      p.has_seq = has_seq;
      p.seq = seq;
      p.expected_drop = expected_drop;
      p.may_drop = may_drop;
      p.tag = tag;
      return p;
    endfunction

    function string sprint();
      return $sformatf("pkt id=%0d flow=%0d slice=%0d cls=%0d ctx=%0d en=%0d len=%0d bytes=%0d",
                       id, flow, slice, cls, ctx, reorder_en, length, data.size());
    endfunction
  endclass

  // APB access seen at the port
  class gk_apb_txn;
    bit write;
    bit [APB_ADDR_W-1:0] addr;
    bit [APB_DATA_W-1:0] wdata;
    bit [3:0] strb;
    bit [APB_DATA_W-1:0] rdata;
    bit slverr;
    longint cycle;
    // Driver bookkeeping
    bit done;
    int unsigned wait_states;
  endclass

  // Credit return seen at the port
  class gk_credit_txn;
    int unsigned units;
    longint cycle;
  endclass

endpackage
