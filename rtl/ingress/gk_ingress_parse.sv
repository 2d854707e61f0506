// Ingress header parser
module gk_ingress_parse
  import gk_pkg::*;
#(
    parameter int unsigned ID_W = 5,
    localparam int unsigned HDR_BYTES = 98,
    localparam int unsigned HDR1_BYTES = HDR_BYTES - BEAT_BYTES
) (
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset in their disable clause
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            launch_valid_i,
    input  logic         [        ID_W-1:0] launch_id_i,
    input  logic         [      DATA_W-1:0] hdr0_i,
    input  logic         [HDR1_BYTES*8-1:0] hdr1_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The class field is carried but never checked
    input  gk_tuser_in_t                    tuser_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            beat_error_i,
    output logic                            result_valid_o,
    output logic         [        ID_W-1:0] result_id_o,
    output gk_drop_e                        result_reason_o,
    output logic                            result_has_seq_o,
    output logic         [       SEQ_W-1:0] result_seq_o
);

  `include "gk_assert.svh"

  localparam int unsigned L3_BYTES = 78;
  localparam int unsigned L4_FIRST = 2;
  localparam int unsigned L4_BYTES = 16;
  localparam int unsigned L2_PLAIN = 14;
  localparam int unsigned L2_TAGGED = 18;
  localparam int unsigned IPV6_HDR_BYTES = 40;
  localparam int unsigned UDP_HDR_BYTES = 8;
  localparam int unsigned GTP_HDR_BYTES = 8;
  localparam int unsigned GTP_OPT_BYTES = 4;
  localparam logic [15:0] TPID_VLAN = 16'h8100;
  localparam logic [15:0] ETYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETYPE_IPV6 = 16'h86dd;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam int unsigned PLEN_W = 17;

  // Align the IP header behind an optional tag
  logic [HDR_BYTES-1:0][7:0] header;
  logic                      vlan_tagged;
  logic [         15:0]      ethertype;
  logic [ L3_BYTES-1:0][7:0] l3_bytes;
  logic                      tuser_bad;
  logic                      range_bad;

  logic                      s1_valid_q;
  logic [     ID_W-1:0]      s1_id_q;
  logic                      s1_tagged_q;
  logic [         15:0]      s1_ethertype_q;
  logic [ L3_BYTES-1:0][7:0] s1_l3_q;
  logic [    LEN_W-1:0]      s1_length_q;
  logic                      s1_tuser_bad_q;
  logic                      s1_range_bad_q;
  logic                      s1_beat_error_q;

  assign header = {hdr1_i, hdr0_i};
  assign vlan_tagged = {header[12], header[13]} == TPID_VLAN;
  assign ethertype = vlan_tagged ? {header[16], header[17]} : {header[12], header[13]};

  always_comb begin
    for (int i = 0; i < L3_BYTES; i++) begin
      l3_bytes[i] = vlan_tagged ? header[L2_TAGGED+i] : header[L2_PLAIN+i];
    end
  end

  assign tuser_bad = (32'(tuser_i.flow) >= NUM_FLOWS) || (32'(tuser_i.slice) >= NUM_SLICES) ||
      (tuser_i.reorder_en && (32'(tuser_i.ctx) >= NUM_CONTEXTS));
  assign range_bad = (32'(tuser_i.length) < MIN_PKT_BYTES) || (32'(tuser_i.length) > MAX_PKT_BYTES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= launch_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch_valid_i) begin
      s1_id_q <= launch_id_i;
      s1_tagged_q <= vlan_tagged;
      s1_ethertype_q <= ethertype;
      s1_l3_q <= l3_bytes;
      s1_length_q <= tuser_i.length;
      s1_tuser_bad_q <= tuser_bad;
      s1_range_bad_q <= range_bad;
      s1_beat_error_q <= beat_error_i;
    end
  end

  // Pick the IP fields and the transport window
  logic                     is_ipv4;
  logic                     is_ipv6;
  logic [         3:0]      ihl;
  logic [         3:0]      ihl_extent;
  logic [        15:0]      total_length;
  logic [        15:0]      payload_length;
  logic                     ip_fields_bad;
  logic [L4_BYTES-1:0][7:0] l4_bytes;
  logic [         6:0]      l2_bytes;
  logic [         6:0]      ip_header_bytes;

  logic                     s2_valid_q;
  logic [    ID_W-1:0]      s2_id_q;
  logic [   LEN_W-1:0]      s2_length_q;
  logic                     s2_tuser_bad_q;
  logic                     s2_range_bad_q;
  logic                     s2_beat_error_q;
  logic                     s2_eth_bad_q;
  logic                     s2_ip_bad_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The UDP checksum and GTP TEID bytes ride along unchecked
  logic [L4_BYTES-1:0][7:0] s2_l4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [         6:0]      s2_eth_end_q;
  logic [         6:0]      s2_ip_end_q;
  logic [  PLEN_W-1:0]      s2_frame_length_q;
  logic [        15:0]      s2_ip_payload_q;

  assign is_ipv4 = s1_ethertype_q == ETYPE_IPV4;
  assign is_ipv6 = s1_ethertype_q == ETYPE_IPV6;
  assign ihl = s1_l3_q[0][3:0];
  assign total_length = {s1_l3_q[2], s1_l3_q[3]};
  assign payload_length = {s1_l3_q[4], s1_l3_q[5]};
  assign l2_bytes = s1_tagged_q ? 7'(L2_TAGGED) : 7'(L2_PLAIN);

  // Count an IHL below 5 as the 20-byte fixed header. Such a packet is dropped as IP, and only
  // the extent check sees this value.
  assign ihl_extent = (ihl < 4'd5) ? 4'd5 : ihl;
  assign ip_header_bytes = is_ipv6 ? 7'(IPV6_HDR_BYTES) : {1'b0, ihl_extent, 2'b00};

  always_comb begin
    if (is_ipv6) begin
      ip_fields_bad = (s1_l3_q[0][7:4] != 4'd6) || (s1_l3_q[6] != PROTO_UDP);
    end else begin
      ip_fields_bad = (s1_l3_q[0][7:4] != 4'd4) || (ihl < 4'd5) || s1_l3_q[6][5] ||
          ({s1_l3_q[6][4:0], s1_l3_q[7]} != 13'd0) || (s1_l3_q[9] != PROTO_UDP);
    end
  end

  always_comb begin
    l4_bytes = '0;
    for (int i = 0; i < L4_BYTES; i++) begin
      if (is_ipv6) begin
        l4_bytes[i] = s1_l3_q[IPV6_HDR_BYTES+L4_FIRST+i];
      end else begin
        for (int words = 5; words < 16; words++) begin
          if (ihl_extent == 4'(words)) begin
            l4_bytes[i] = s1_l3_q[4*words+L4_FIRST+i];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_id_q <= s1_id_q;
      s2_length_q <= s1_length_q;
      s2_tuser_bad_q <= s1_tuser_bad_q;
      s2_range_bad_q <= s1_range_bad_q;
      s2_beat_error_q <= s1_beat_error_q;
      s2_eth_bad_q <= !is_ipv4 && !is_ipv6;
      s2_ip_bad_q <= ip_fields_bad;
      s2_l4_q <= l4_bytes;
      s2_eth_end_q <= l2_bytes;
      s2_ip_end_q <= l2_bytes + ip_header_bytes;
      s2_frame_length_q <= is_ipv6 ?
          PLEN_W'(l2_bytes) + PLEN_W'(IPV6_HDR_BYTES) + PLEN_W'(payload_length) :
          PLEN_W'(l2_bytes) + PLEN_W'(total_length);
      s2_ip_payload_q <= is_ipv6 ? payload_length : total_length - 16'({ihl, 2'b00});
    end
  end

  // Check UDP, GTP and the length fields
  logic     [      15:0] udp_port;
  logic     [      15:0] udp_length;
  logic     [       2:0] gtp_version;
  logic                  gtp_type;
  logic     [       2:0] gtp_options;
  logic     [      15:0] gtp_length;
  logic                  gtp_option;
  logic                  udp_bad;
  logic                  gtp_bad;
  logic     [       6:0] udp_end;
  logic     [       6:0] gtp_end;
  logic     [PLEN_W-1:0] length_ext;
  logic                  eth_short;
  logic                  ip_short;
  logic                  udp_short;
  logic                  gtp_short;
  logic                  frame_bad;
  logic                  udp_length_bad;
  logic                  gtp_length_bad;
  gk_drop_e              reason;

  assign udp_port = {s2_l4_q[0], s2_l4_q[1]};
  assign udp_length = {s2_l4_q[2], s2_l4_q[3]};
  assign gtp_version = s2_l4_q[6][7:5];
  assign gtp_type = s2_l4_q[6][4];
  assign gtp_options = s2_l4_q[6][2:0];
  assign gtp_length = {s2_l4_q[8], s2_l4_q[9]};
  assign gtp_option = |gtp_options;
  assign udp_bad = udp_port != 16'(GTPU_PORT);
  assign gtp_bad = (gtp_version != 3'd1) || !gtp_type || (s2_l4_q[7] != 8'(GTP_GPDU));

  assign udp_end = s2_ip_end_q + 7'(UDP_HDR_BYTES);
  assign gtp_end = udp_end + 7'(GTP_HDR_BYTES) + (gtp_option ? 7'(GTP_OPT_BYTES) : 7'd0);

  assign length_ext = PLEN_W'(s2_length_q);
  assign eth_short = length_ext < PLEN_W'(s2_eth_end_q);
  assign ip_short = length_ext < PLEN_W'(s2_ip_end_q);
  assign udp_short = length_ext < PLEN_W'(udp_end);
  assign gtp_short = length_ext < PLEN_W'(gtp_end);

  assign frame_bad = !((length_ext == s2_frame_length_q) ||
      ((s2_frame_length_q < PLEN_W'(MIN_FRAME_BYTES)) && (length_ext == PLEN_W'(MIN_FRAME_BYTES))));
  assign udp_length_bad = udp_length != s2_ip_payload_q;
  assign gtp_length_bad = PLEN_W'(gtp_length) + PLEN_W'(UDP_HDR_BYTES + GTP_HDR_BYTES) !=
      PLEN_W'(udp_length);

  // Pick the first reason that holds
  always_comb begin
    if (s2_tuser_bad_q) begin
      reason = DROP_TUSER;
    end else if (s2_range_bad_q || eth_short) begin
      reason = DROP_LENGTH;
    end else if (s2_eth_bad_q) begin
      reason = DROP_ETH;
    end else if (ip_short) begin
      reason = DROP_LENGTH;
    end else if (s2_ip_bad_q) begin
      reason = DROP_IP;
    end else if (udp_short) begin
      reason = DROP_LENGTH;
    end else if (udp_bad) begin
      reason = DROP_UDP;
    end else if (gtp_short) begin
      reason = DROP_LENGTH;
    end else if (gtp_bad) begin
      reason = DROP_GTP;
    end else if (frame_bad || udp_length_bad || gtp_length_bad || s2_beat_error_q) begin
      reason = DROP_LENGTH;
    end else begin
      reason = DROP_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
    end else begin
      result_valid_o <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      result_id_o <= s2_id_q;
      result_reason_o <= reason;
      result_has_seq_o <= gtp_options[1];
      result_seq_o <= {s2_l4_q[14], s2_l4_q[15]};
    end
  end

  // Check launch spacing
  `GK_ASSERT_NEVER(LaunchBackToBack_A, launch_valid_i && s1_valid_q)
  `GK_ASSERT_KNOWN(ResultValidKnown_A, result_valid_o)

endmodule
