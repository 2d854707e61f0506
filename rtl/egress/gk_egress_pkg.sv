// Egress internal types
package gk_egress_pkg;

  import gk_pkg::*;

  localparam int unsigned ROW_IDX_W = $clog2(MAX_PKT_BEATS / BEATS_PER_ROW);
  localparam int unsigned DESC_DEPTH = 8;
  localparam int unsigned DESC_READY_ROOM = 4;
  localparam int unsigned DATA_BEATS = 128;
  localparam int unsigned DATA_PTR_W = $clog2(DATA_BEATS);
  localparam int unsigned DATA_CNT_W = DATA_PTR_W + 1;
  localparam int unsigned INFO_DEPTH = 64;
  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned SPLICE_DEPTH = 8;
  localparam int unsigned CELL_BEAT_W = $clog2(CELL_BYTES / BEAT_BYTES);

  // Packet as the egress keeps it
  typedef struct packed {
    gk_pkt_t               pkt;
    logic [BEAT_CNT_W-1:0] beats;
    logic [ROW_IDX_W-1:0]  last_row;
    logic                  odd_beats;
  } gk_egress_pkt_t;

  // Packet as the output side needs it
  typedef struct packed {
    gk_pkt_t               pkt;
    logic [BEAT_CNT_W-1:0] beats;
  } gk_egress_info_t;

  // Beat on its way to m_axis
  typedef struct packed {
    logic [DATA_W-1:0]      data;
    logic [KEEP_W-1:0]      keep;
    logic                   first;
    logic                   last;
    logic                   cell_end;
    logic [TUSER_OUT_W-1:0] user;
    gk_pkt_t                pkt;
  } gk_egress_beat_t;

  // Derive beat and row counts from the length
  function automatic gk_egress_pkt_t egress_pkt(gk_pkt_t pkt);
    gk_egress_pkt_t result;
    logic [LEN_W-1:0] last_byte;
    last_byte        = pkt.info.len - 1'b1;
    result.pkt       = pkt;
    result.beats     = BEAT_CNT_W'(last_byte >> $clog2(BEAT_BYTES)) + 1'b1;
    result.last_row  = ROW_IDX_W'(last_byte >> $clog2(BEAT_BYTES * BEATS_PER_ROW));
    result.odd_beats = !last_byte[$clog2(BEAT_BYTES)];
    return result;
  endfunction

endpackage
