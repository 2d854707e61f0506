// Gakyid-TM testbench components
package gk_tb_pkg;

  import gk_pkg::*;
  import gk_txn_pkg::*;

  typedef virtual gk_tm_if gk_vif;

  // Line rate: 100 Gb/s at 400 MHz is 31.25 bytes per cycle, kept in quarter bytes
  localparam int unsigned LINE_QBYTES_PER_CYCLE = 125;
  localparam int unsigned WIRE_OVERHEAD_BYTES = 20;

  // Error count shared by every component
  class gk_log;
    static int unsigned errors;
    static int unsigned max_print = 20;
    static bit verbose;

    static function void error(string msg);
      errors++;
      if (errors <= max_print) $display("ERROR: %s", msg);
      if (errors == max_print) $display("ERROR: further errors are counted, not printed");
    endfunction

    // Count a figure check under its name. A miss is printed and kept apart from the errors,
    // so that the known-issues list can excuse it by name.
    static int unsigned checks[string];
    static int unsigned misses[string];

    static function void check(string name, bit met, string msg);
      if (!checks.exists(name)) checks[name] = 0;
      checks[name]++;
      if (met) return;
      if (!misses.exists(name)) misses[name] = 0;
      misses[name]++;
      if (misses[name] <= max_print) $display("MISS %s: %s", name, msg);
    endfunction

    static function void info(string msg);
      $display("%s", msg);
    endfunction

    static function void debug(string msg);
      if (verbose) $display("  %s", msg);
    endfunction
  endclass

  // Receiver of port events
  virtual class gk_observer;
    pure virtual function void on_reset(longint cycle);
    pure virtual function void on_ingress(gk_packet p);
    pure virtual function void on_egress(gk_packet p);
    pure virtual function void on_apb(gk_apb_txn t);
    pure virtual function void on_credit(gk_credit_txn t);
    pure virtual function void final_check();
    pure virtual function int unsigned error_count();
  endclass

  // libpcap files
  class gk_pcap;
    static function int unsigned read_le32(int fd);
      int unsigned value;
      value = 0;
      for (int i = 0; i < 4; i++) value |= ($fgetc(fd) & 'hff) << (8 * i);
      return value;
    endfunction

    static function void write_le32(int fd, int unsigned value);
      $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
    endfunction

    // Read every record of a little-endian microsecond pcap
    static function int read(string path, ref gk_packet packets[$]);
      int fd;
      int unsigned magic;
      int unsigned caplen;
      int count;
      fd = $fopen(path, "rb");
      if (fd == 0) begin
        gk_log::error($sformatf("cannot open pcap %s", path));
        return -1;
      end
      magic = read_le32(fd);
      if (magic != 32'ha1b2c3d4) begin
        gk_log::error($sformatf("%s: unsupported pcap magic %08x", path, magic));
        $fclose(fd);
        return -1;
      end
      for (int i = 0; i < 5; i++) void'(read_le32(fd));
      count = 0;
      while (1) begin
        gk_packet p;
        int c;
        c = $fgetc(fd);
        if (c == -1) break;
        $ungetc(c, fd);
        void'(read_le32(fd));
        void'(read_le32(fd));
        caplen = read_le32(fd);
        void'(read_le32(fd));
        p = new();
        for (int unsigned i = 0; i < caplen; i++) p.data.push_back(8'($fgetc(fd)));
        p.length = LEN_W'(caplen);
        p.id = count;
        packets.push_back(p);
        count++;
      end
      $fclose(fd);
      return count;
    endfunction

    int fd;

    function bit open(string path);
      fd = $fopen(path, "wb");
      if (fd == 0) begin
        gk_log::error($sformatf("cannot write pcap %s", path));
        return 0;
      end
      write_le32(fd, 32'ha1b2c3d4);
      $fwrite(fd, "%c%c%c%c", 8'd2, 8'd0, 8'd4, 8'd0);
      write_le32(fd, 0);
      write_le32(fd, 0);
      write_le32(fd, 65535);
      write_le32(fd, 1);
      return 1;
    endfunction

    // Store the cycle number as the timestamp in microseconds
    function void write(gk_packet p, longint cycle);
      if (fd == 0) return;
      write_le32(fd, 32'(cycle / 1000000));
      write_le32(fd, 32'(cycle % 1000000));
      write_le32(fd, p.data.size());
      write_le32(fd, p.data.size());
      foreach (p.data[i]) $fwrite(fd, "%c", p.data[i]);
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

  // Corpus side file: one line per pcap record
  class gk_corpus;
    gk_packet packets[$];

    static function gk_drop_e reason_from_name(string name);
      gk_drop_e reason;
      reason = reason.first();
      do begin
        if (reason.name() == {"DROP_", name}) return reason;
        reason = reason.next();
      end while (reason != reason.first());
      gk_log::error($sformatf("unknown drop reason %s in corpus", name));
      return DROP_NONE;
    endfunction

    // Load a pcap and apply tuser, keep fault and expected reason from its side file
    function int load(string pcap_path, string side_path);
      int fd;
      int n;
      int index;
      int flow, slice, cls, ctx, en, length, keep_mode;
      string reason;
      string tag;
      packets.delete();
      if (gk_pcap::read(pcap_path, packets) < 0) return -1;
      fd = $fopen(side_path, "r");
      if (fd == 0) begin
        gk_log::error($sformatf("cannot open corpus side file %s", side_path));
        return -1;
      end
      n = 0;
      while (!$feof(fd)) begin
        string line;
        void'($fgets(line, fd));
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%d %d %d %d %d %d %d %d %s %s", index, flow, slice, cls, ctx, en,
                    length, keep_mode, reason, tag) != 10)
          continue;
        if (index >= packets.size()) begin
          gk_log::error($sformatf("%s: record %0d beyond the pcap", side_path, index));
          break;
        end
        packets[index].flow = TU_FLOW_W'(flow);
        packets[index].slice = TU_SLICE_W'(slice);
        packets[index].cls = CLASS_W'(cls);
        packets[index].ctx = TU_CTX_W'(ctx);
        packets[index].reorder_en = en[0];
        packets[index].length = LEN_W'(length);
        packets[index].expected_drop = reason_from_name(reason);
        packets[index].tag = tag;
        apply_keep_fault(packets[index], keep_mode);
        n++;
      end
      $fclose(fd);
      if (n != packets.size())
        gk_log::error($sformatf("%s: %0d side lines for %0d records", side_path, n, packets.size()));
      return n;
    endfunction

    // Keep faults: 1 is a hole in the last beat, 2 is a short middle beat. Both hit
    // payload bytes past 98, because a cleared lane reads as zero to the parser and a
    // cleared header byte would give another reason.
    static function void apply_keep_fault(gk_packet p, int mode);
      int unsigned beats;
      int unsigned last_bytes;
      int unsigned hole;
      if (mode == 0) return;
      beats = (p.data.size() + BEAT_BYTES - 1) / BEAT_BYTES;
      last_bytes = p.data.size() - (beats - 1) * BEAT_BYTES;
      while (p.data.size() < beats * BEAT_BYTES) p.data.push_back(8'h00);
      p.keep.delete();
      for (int unsigned b = 0; b < beats; b++) begin
        bit [KEEP_W-1:0] keep;
        keep = (b == beats - 1) ? KEEP_W'((65'd1 << last_bytes) - 1) : '1;
        p.keep.push_back(keep);
      end
      if (mode == 1) begin
        if (last_bytes < 3) begin
          p.keep[beats-1] = KEEP_W'(3'b101);
        end else begin
          hole = last_bytes - 2;
          p.keep[beats-1][hole] = 1'b0;
        end
      end else if (mode == 2) begin
        p.keep[beats >= 3 ? 1 : 0][BEAT_BYTES-1] = 1'b0;
      end
    endfunction
  endclass

  // Faults the source can put into a frame
  typedef enum {
    FAULT_ETH_TYPE,
    FAULT_IP_VERSION,
    FAULT_IP_IHL,
    FAULT_IP_FRAG,
    FAULT_IP_PROTO,
    FAULT_UDP_PORT,
    FAULT_GTP_VERSION,
    FAULT_GTP_PT,
    FAULT_GTP_TYPE,
    FAULT_LEN_IP,
    FAULT_LEN_UDP,
    FAULT_LEN_GTP,
    FAULT_LEN_OVER,
    FAULT_LEN_SHORT,
    FAULT_KEEP_HOLE,
    FAULT_KEEP_FIRST,
    FAULT_TUSER
  } gk_fault_e;

  // GTP-U frame builder
  class gk_gtpu;
    bit ipv6;
    bit vlan;
    bit has_seq;
    bit [SEQ_W-1:0] seq;
    bit [31:0] teid;
    bit [15:0] sport = 16'd2152;
    bit [15:0] dport = GTPU_PORT;

    static function int unsigned header_bytes(bit ipv6, bit vlan, bit has_seq);
      return 14 + (vlan ? 4 : 0) + (ipv6 ? 40 : 20) + 8 + 8 + (has_seq ? 4 : 0);
    endfunction

    static function void put16(ref byte unsigned d[$], input bit [15:0] v);
      d.push_back(v[15:8]);
      d.push_back(v[7:0]);
    endfunction

    static function void put32(ref byte unsigned d[$], input bit [31:0] v);
      put16(d, v[31:16]);
      put16(d, v[15:0]);
    endfunction

    // Build a frame of exactly length bytes, padding to 60 bytes where shorter
    function void build(gk_packet p, int unsigned length, int unsigned id);
      byte unsigned d[$];
      int unsigned hdr;
      int unsigned ip_start;
      int unsigned payload;
      int unsigned gtp_len;
      int unsigned frame;
      bit [31:0] sum;
      hdr = header_bytes(ipv6, vlan, has_seq);
      frame = length;
      if (frame < hdr) frame = hdr;
      payload = frame - hdr;

      // Ethernet
      put32(d, 32'h02_00_00_00);
      put16(d, 16'h0001);
      put32(d, 32'h02_00_00_00);
      put16(d, 16'h0002);
      if (vlan) begin
        put16(d, 16'h8100);
        put16(d, 16'(id % 4094 + 1));
      end
      put16(d, ipv6 ? 16'h86dd : 16'h0800);

      // IP
      gtp_len = payload + (has_seq ? 4 : 0);
      ip_start = d.size();
      if (ipv6) begin
        put32(d, 32'h6000_0000);
        put16(d, 16'(8 + 8 + gtp_len));
        d.push_back(8'd17);
        d.push_back(8'd64);
        for (int i = 0; i < 16; i++) d.push_back(8'(i == 0 ? 8'h20 : (i == 15 ? 1 : 0)));
        for (int i = 0; i < 16; i++) d.push_back(8'(i == 0 ? 8'h20 : (i == 15 ? 2 : 0)));
      end else begin
        put16(d, 16'h4500);
        put16(d, 16'(20 + 8 + 8 + gtp_len));
        put16(d, 16'(id));
        put16(d, 16'h4000);
        d.push_back(8'd64);
        d.push_back(8'd17);
        put16(d, 16'h0000);
        put32(d, 32'h0a00_0001);
        put32(d, 32'h0a00_0002);
        sum = 0;
        for (int i = 0; i < 20; i += 2) sum += {d[ip_start+i], d[ip_start+i+1]};
        sum = (sum & 32'hffff) + (sum >> 16);
        sum = (sum & 32'hffff) + (sum >> 16);
        d[ip_start+10] = ~sum[15:8];
        d[ip_start+11] = ~sum[7:0];
      end

      // UDP, zero checksum
      put16(d, sport);
      put16(d, dport);
      put16(d, 16'(8 + 8 + gtp_len));
      put16(d, 16'h0000);

      // GTPv1-U
      d.push_back(has_seq ? 8'h32 : 8'h30);
      d.push_back(8'(GTP_GPDU));
      put16(d, 16'(gtp_len));
      put32(d, teid);
      if (has_seq) begin
        put16(d, seq);
        d.push_back(8'h00);
        d.push_back(8'h00);
      end

      // Payload starts with the packet id
      for (int unsigned i = 0; i < payload; i++)
        d.push_back(i < 4 ? 8'(id >> (8 * (3 - i))) : 8'($urandom));
      p.data = d;
      p.length = LEN_W'(d.size());
      p.has_seq = has_seq;
      p.seq = seq;
      p.id = id;
    endfunction

    // Break a frame built by build() in one way and set the reason it must be dropped for
    function void corrupt(gk_packet p, gk_fault_e fault);
      int unsigned l3;
      int unsigned l4;
      int unsigned gtp;
      l3 = vlan ? 18 : 14;
      l4 = l3 + (ipv6 ? 40 : 20);
      gtp = l4 + 8;
      p.expected_drop = DROP_LENGTH;
      case (fault)
        FAULT_ETH_TYPE: begin
          p.data[l3-2] = 8'h08;
          p.data[l3-1] = 8'h06;
          p.expected_drop = DROP_ETH;
        end
        FAULT_IP_VERSION: begin
          p.data[l3] = ipv6 ? 8'h40 : 8'h55;
          p.expected_drop = DROP_IP;
        end
        FAULT_IP_IHL: begin
          if (ipv6) p.data[l3+6] = 8'd0;
          else p.data[l3] = 8'h44;
          p.expected_drop = DROP_IP;
        end
        FAULT_IP_FRAG: begin
          if (ipv6) p.data[l3+6] = 8'd44;
          else p.data[l3+6] = 8'h20;
          p.expected_drop = DROP_IP;
        end
        FAULT_IP_PROTO: begin
          p.data[ipv6 ? l3 + 6 : l3 + 9] = 8'd6;
          p.expected_drop = DROP_IP;
        end
        FAULT_UDP_PORT: begin
          p.data[l4+3] = p.data[l4+3] + 8'd1;
          p.expected_drop = DROP_UDP;
        end
        FAULT_GTP_VERSION: begin
          p.data[gtp] = (p.data[gtp] & 8'h1f) | 8'h40;
          p.expected_drop = DROP_GTP;
        end
        FAULT_GTP_PT: begin
          p.data[gtp] = p.data[gtp] & 8'hef;
          p.expected_drop = DROP_GTP;
        end
        FAULT_GTP_TYPE: begin
          p.data[gtp+1] = 8'd1;
          p.expected_drop = DROP_GTP;
        end
        FAULT_LEN_IP: p.data[ipv6 ? l3 + 5 : l3 + 3] = p.data[ipv6 ? l3 + 5 : l3 + 3] + 8'd4;
        FAULT_LEN_UDP: p.data[l4+5] = p.data[l4+5] + 8'd4;
        FAULT_LEN_GTP: p.data[gtp+3] = p.data[gtp+3] + 8'd4;
        FAULT_LEN_OVER: begin
          int unsigned extra;
          extra = $urandom_range(1, 300);
          if (p.data.size() + extra > MAX_PKT_BYTES) p.data = p.data[0:p.data.size()-2];
          else repeat (extra) p.data.push_back(8'($urandom));
        end
        FAULT_LEN_SHORT: begin
          int unsigned keep_bytes;
          int unsigned hdr;
          hdr = header_bytes(ipv6, vlan, has_seq);
          if (p.data.size() < hdr + 3) begin
            p.data.push_back(8'h00);
          end else begin
            keep_bytes = $urandom_range(p.data.size() - 1, hdr + 1);
            p.data = p.data[0:keep_bytes-1];
          end
        end
        FAULT_KEEP_HOLE, FAULT_KEEP_FIRST: begin
          if (p.data.size() < 130) repeat (4) p.data.push_back(8'h00);
          else gk_corpus::apply_keep_fault(p, fault == FAULT_KEEP_HOLE ? 1 : 2);
        end
        FAULT_TUSER: p.expected_drop = DROP_TUSER;
        default: p.expected_drop = DROP_NONE;
      endcase
    endfunction
  endclass

  // Random GTP-U traffic
  class gk_traffic;
    int unsigned num_flows = 64;
    int unsigned first_flow = 0;
    int unsigned num_slices = NUM_SLICES;
    int unsigned len_min = 78;
    int unsigned len_max = 1518;
    int unsigned ipv6_pct = 30;
    int unsigned vlan_pct = 30;
    int unsigned reorder_pct = 0;
    int unsigned reorder_flows = NUM_CONTEXTS;
    int unsigned dup_pct = 0;
    int unsigned late_pct = 0;
    // Chance in percent of a malformed frame, with a random fault
    int unsigned malformed_pct = 0;
    // Slice and class for every packet, or -1 to follow the flow
    int fixed_slice = -1;
    int fixed_class = -1;
    int unsigned seq_start = 65500;
    int unsigned next_id = 1;
    // Chance in percent that a sequenced packet is sent up to displace_max places later on its context
    int unsigned displace_pct = 0;
    int unsigned displace_max = 8;
    // Percent of packets sent on the first reorder_flows flows, all with reordering on
    int unsigned reorder_share = 0;
    bit [SEQ_W-1:0] ctx_seq[int unsigned];
    gk_packet stashed[int unsigned];
    int unsigned stash_count[int unsigned];
    gk_packet ready[$];
    int unsigned generated;

    // Return the next packet, releasing a displaced one once its turn has passed
    function gk_packet next();
      gk_packet p;
      if (ready.size() != 0) return ready.pop_front();
      p = make();
      if (!p.reorder_en || displace_pct == 0 || p.expected_drop != DROP_NONE) return p;
      if (stashed.exists(p.ctx)) begin
        if (stash_count[p.ctx] <= 1) begin
          ready.push_back(stashed[p.ctx]);
          stashed.delete(p.ctx);
        end else begin
          stash_count[p.ctx]--;
        end
        return p;
      end
      if ($urandom_range(99) < displace_pct) begin
        stashed[p.ctx] = p;
        stash_count[p.ctx] = $urandom_range(displace_max, 1);
        return make();
      end
      return p;
    endfunction

    // Send the displaced packets that are still waiting
    function void flush(ref gk_packet out[$]);
      foreach (stashed[c]) out.push_back(stashed[c]);
      stashed.delete();
    endfunction

    // Flow f sits on slice f mod slices, class f / slices mod 8, context f
    function gk_packet make();
      gk_packet p;
      gk_gtpu gtpu;
      int unsigned flow;
      int unsigned length;
      int unsigned hdr;
      bit reorder;
      bit late;
      p = new();
      gtpu = new();
      late = 0;
      if (reorder_share != 0) begin
        reorder = $urandom_range(99) < reorder_share;
        flow = reorder ? $urandom_range(reorder_flows - 1) :
            $urandom_range(first_flow + num_flows - 1, reorder_flows);
      end else begin
        flow = first_flow + $urandom_range(num_flows - 1);
        reorder = (flow < reorder_flows) && ($urandom_range(99) < reorder_pct);
      end
      gtpu.ipv6 = $urandom_range(99) < ipv6_pct;
      gtpu.vlan = $urandom_range(99) < vlan_pct;
      gtpu.has_seq = reorder;
      gtpu.teid = 32'h1000_0000 + flow;
      if (reorder) begin
        // the first packet of a context syncs it, so it is never a duplicate or late
        if (!ctx_seq.exists(flow)) begin
          ctx_seq[flow] = SEQ_W'(seq_start + flow);
          gtpu.seq = ctx_seq[flow];
          ctx_seq[flow] = ctx_seq[flow] + 1;
        end else if (dup_pct != 0 && $urandom_range(99) < dup_pct) begin
          gtpu.seq = ctx_seq[flow] - SEQ_W'($urandom_range(1, 8));
        end else if (late_pct != 0 && $urandom_range(99) < late_pct) begin
          gtpu.seq = ctx_seq[flow] - SEQ_W'($urandom_range(200, 30000));
          late = 1;
        end else begin
          gtpu.seq = ctx_seq[flow];
          ctx_seq[flow] = ctx_seq[flow] + 1;
        end
      end
      length = $urandom_range(len_max, len_min);
      hdr = gk_gtpu::header_bytes(gtpu.ipv6, gtpu.vlan, gtpu.has_seq);
      if (length < hdr) length = hdr;
      gtpu.build(p, length, next_id);
      p.flow = TU_FLOW_W'(flow);
      p.slice = TU_SLICE_W'(flow % num_slices);
      p.cls = CLASS_W'((flow / num_slices) % NUM_CLASSES);
      p.ctx = reorder ? TU_CTX_W'(flow) : TU_CTX_W'($urandom);
      p.reorder_en = reorder;
      p.may_drop = reorder;
      p.expected_drop = late ? DROP_LATE : DROP_NONE;
      if (fixed_slice >= 0) p.slice = TU_SLICE_W'(fixed_slice);
      if (fixed_class >= 0) p.cls = CLASS_W'(fixed_class);

      // Break the frame, leaving sequenced frames alone so their contexts stay in order
      if (!reorder && malformed_pct != 0 && $urandom_range(99) < malformed_pct) begin
        gk_fault_e fault;
        fault = gk_fault_e'($urandom_range(FAULT_TUSER));
        if (fault == FAULT_TUSER) begin
          if (NUM_FLOWS < 16384) p.flow = TU_FLOW_W'($urandom_range(16383, NUM_FLOWS));
          else fault = FAULT_GTP_TYPE;
        end
        gtpu.corrupt(p, fault);
        p.tag = fault.name();
      end
      next_id++;
      generated++;
      return p;
    endfunction
  endclass

  // AXI4-Stream source
  class gk_axis_source;
    gk_vif vif;
    gk_packet queue[$];
    gk_packet in_flight[$];
    // Offered rate as a fraction of line rate, 0 sends back to back
    real rate;
    // Chance in percent of an idle cycle before each beat
    int unsigned gap_pct;
    real next_start;
    int unsigned sent;
    int unsigned aborted;
    bit busy;

    function new(gk_vif vif);
      this.vif = vif;
    endfunction

    function void reset_state();
      in_flight.delete();
      next_start = 0;
      busy = 0;
    endfunction

    function void push(gk_packet p);
      queue.push_back(p);
    endfunction

    function bit idle();
      return queue.size() == 0 && !busy;
    endfunction

    task run();
      vif.s_tvalid <= 0;
      vif.s_tlast <= 0;
      @(posedge vif.clk);
      forever begin
        gk_packet p;

        // Start the next packet at the edge that took the last beat, so packets go back to back
        if (!vif.rst_n || queue.size() == 0) begin
          @(posedge vif.clk);
          continue;
        end

        // Pace to the offered rate
        if (rate > 0.0) begin
          if (real'(vif.cycle) + 1.0 < next_start) begin
            @(posedge vif.clk);
            continue;
          end
          if (next_start < real'(vif.cycle) - 2000.0) next_start = real'(vif.cycle) - 2000.0;
          next_start += real'(queue[0].data.size() + WIRE_OVERHEAD_BYTES) * 4.0 /
              (real'(LINE_QBYTES_PER_CYCLE) * rate);
        end
        p = queue.pop_front();
        busy = 1;
        drive(p);
        busy = 0;
      end
    endtask

    // Drive every beat, starting in the cycle after the current edge
    task drive(gk_packet p);
      int unsigned beats;
      beats = p.num_beats();
      in_flight.push_back(p);
      for (int unsigned b = 0; b < beats; b++) begin
        logic [DATA_W-1:0] data;
        logic [KEEP_W-1:0] keep;
        while (gap_pct != 0 && $urandom_range(99) < gap_pct) begin
          vif.s_tvalid <= 0;
          @(posedge vif.clk);
          if (!vif.rst_n) begin
            abort();
            return;
          end
        end
        data = 'x;
        keep = '0;
        for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
          int unsigned index = b * BEAT_BYTES + i;
          if (index < p.data.size()) begin
            data[8*i+:8] = p.data[index];
            keep[i] = 1'b1;
          end else begin
            data[8*i+:8] = 8'($urandom);
          end
        end
        if (p.keep.size() != 0) keep = p.keep[b];
        vif.s_tdata <= data;
        vif.s_tkeep <= keep;
        vif.s_tlast <= (b == beats - 1);
        vif.s_tuser <= (b == 0) ? p.tuser_in() : TUSER_IN_W'({$urandom, $urandom});
        vif.s_tvalid <= 1;
        do @(posedge vif.clk); while (vif.rst_n && !vif.s_tready);
        if (!vif.rst_n) begin
          abort();
          return;
        end
      end
      vif.s_tvalid <= 0;
      vif.s_tlast <= 0;
      sent++;
    endtask

    function void abort();
      vif.s_tvalid <= 0;
      vif.s_tlast <= 0;
      aborted++;
    endfunction
  endclass

  // Ingress monitor
  class gk_in_monitor;
    gk_vif vif;
    gk_axis_source source;
    gk_observer observers[$];
    gk_packet current;
    int unsigned beat_index;
    int unsigned packets;
    int unsigned tready_low_cycles;

    function new(gk_vif vif, gk_axis_source source);
      this.vif = vif;
      this.source = source;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          current = null;
          continue;
        end
        if (vif.s_tvalid && !vif.s_tready) tready_low_cycles++;
        if (vif.s_tvalid && vif.s_tready) sample();
      end
    endtask

    function void sample();
      if (current == null) begin
        current = new();
        current.set_tuser_in(vif.s_tuser);
        current.first_cycle = vif.cycle;
        beat_index = 0;
      end
      current.keep.push_back(vif.s_tkeep);
      for (int i = 0; i < BEAT_BYTES; i++)
        if (vif.s_tkeep[i]) current.data.push_back(vif.s_tdata[8*i+:8]);
      if (beat_index == 1 || (beat_index == 0 && vif.s_tlast)) current.decision_cycle = vif.cycle;
      beat_index++;
      if (vif.s_tlast) begin
        current.last_cycle = vif.cycle;
        finish();
        current = null;
      end
    endfunction

    // Take the stimulus record, confirm the bench drove it, pass it on
    function void finish();
      gk_packet stimulus;
      if (source.in_flight.size() == 0) begin
        gk_log::error($sformatf("ingress packet at cycle %0d with no stimulus", vif.cycle));
        return;
      end
      stimulus = source.in_flight.pop_front();
      current.id = stimulus.id;
      current.has_seq = stimulus.has_seq;
      current.seq = stimulus.seq;
      current.expected_drop = stimulus.expected_drop;
      current.may_drop = stimulus.may_drop;
      current.tag = stimulus.tag;
      if (current.tuser_in() != stimulus.tuser_in())
        gk_log::error($sformatf("ingress tuser seen %012x, driven %012x", current.tuser_in(),
                                stimulus.tuser_in()));
      if (stimulus.keep.size() == 0 && current.data != stimulus.data)
        gk_log::error($sformatf("ingress bytes seen differ from bytes driven, %s",
                                stimulus.sprint()));
      if (stimulus.keep.size() == 0) current.keep.delete();
      packets++;
      foreach (observers[i]) observers[i].on_ingress(current);
    endfunction
  endclass

  // Egress monitor with stream rule checks
  class gk_out_monitor;
    gk_vif vif;
    gk_observer observers[$];
    gk_packet current;
    int unsigned beat_index;
    int unsigned packets;
    longint unsigned bytes;
    longint last_beat_cycle;
    longint ready_since;
    longint valid_since = -1;

    function new(gk_vif vif);
      this.vif = vif;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          current = null;
          last_beat_cycle = 0;
          ready_since = 0;
          valid_since = -1;
          continue;
        end
        if (!vif.m_tready) ready_since = vif.cycle + 1;
        if (vif.m_tvalid && current == null && valid_since < 0) valid_since = vif.cycle;
        if (vif.m_tvalid && vif.m_tready) sample();
      end
    endtask

    function void sample();
      bit [KEEP_W-1:0] keep;
      keep = vif.m_tkeep;
      if (current == null) begin
        current = new();
        current.set_tuser_out(vif.m_tuser);
        current.first_cycle = vif.cycle;
        current.valid_cycle = valid_since;
        current.ready_since = ready_since;
        valid_since = -1;
        beat_index = 0;
        if (vif.m_tuser[TUSER_OUT_W-1-:3] != 0)
          gk_log::error($sformatf("egress tuser bits 39:37 not zero at cycle %0d", vif.cycle));
      end
      if (beat_index != 0 && vif.m_tuser != 0)
        gk_log::error($sformatf("egress tuser %010x not zero after the first beat at cycle %0d",
                                vif.m_tuser, vif.cycle));
      if (!vif.m_tlast && keep != '1)
        gk_log::error($sformatf("egress tkeep %016x not full on a middle beat at cycle %0d", keep,
                                vif.cycle));
      if (vif.m_tlast && (keep == 0 || (keep & (keep + 1)) != 0))
        gk_log::error($sformatf("egress tkeep %016x not contiguous on the last beat at cycle %0d",
                                keep, vif.cycle));
      for (int i = 0; i < BEAT_BYTES; i++) if (keep[i]) current.data.push_back(vif.m_tdata[8*i+:8]);
      if (beat_index == 1 || (beat_index == 0 && vif.m_tlast)) current.decision_cycle = vif.cycle;
      beat_index++;
      last_beat_cycle = vif.cycle;
      if (vif.m_tlast) begin
        current.last_cycle = vif.cycle;
        if (current.data.size() != current.length)
          gk_log::error($sformatf("egress packet of %0d bytes carries tuser length %0d",
                                  current.data.size(), current.length));
        packets++;
        bytes += current.data.size();
        foreach (observers[i]) observers[i].on_egress(current);
        current = null;
      end
    endfunction
  endclass

  // AXI4-Stream sink, random backpressure
  class gk_axis_sink;
    gk_vif vif;
    // Percent of cycles with tready high, 100 for none
    int unsigned ready_pct = 100;
    // Hold each ready level for a random run of up to this many cycles
    int unsigned run_max = 1;

    function new(gk_vif vif);
      this.vif = vif;
    endfunction

    task run();
      bit level;
      int unsigned left;
      vif.m_tready <= 0;
      left = 0;
      forever begin
        @(posedge vif.clk);
        if (left == 0) begin
          level = $urandom_range(99) < ready_pct;
          left = $urandom_range(run_max, 1);
        end
        left--;
        vif.m_tready <= level;
      end
    endtask
  endclass

  // MAC credit model
  class gk_credit_model;
    typedef enum {
      DRAIN_LINE,
      DRAIN_FAST,
      DRAIN_PACKET
    } drain_e;

    gk_vif vif;
    gk_observer observers[$];
    int unsigned pool = 256;
    drain_e drain = DRAIN_LINE;
    // Largest return in one transfer, 1 returns one unit at a time
    int unsigned max_units = 255;
    // Hold returns until this many units are pending, 0 returns at once
    int unsigned burst;
    // Chance in percent of a cycle without a transfer
    int unsigned gap_pct;
    // No byte leaves the wire while set, so no unit comes back
    bit wire_stopped;

    int unsigned mac_queue[$];
    bit mac_last[$];
    int unsigned wire_units;
    longint unsigned packet_returns;
    int unsigned budget;
    int unsigned pending;
    int unsigned driven;
    bit in_packet;
    longint unsigned returned;
    longint unsigned transfers;
    longint first_transfer_cycle;

    function new(gk_vif vif);
      this.vif = vif;
    endfunction

    function void reset_state();
      mac_queue.delete();
      mac_last.delete();
      wire_units = 0;
      budget = 0;
      pending = pool;
      driven = 0;
      in_packet = 0;
      first_transfer_cycle = -1;
    endfunction

    task run();
      vif.credit_valid <= 0;
      vif.credit_units <= 0;
      reset_state();
      forever begin
        @(posedge vif.clk);
        step();
      end
    endtask

    function void step();
      // Account the transfer offered in the last cycle
      if (driven != 0) begin
        if (vif.rst_n) begin
          gk_credit_txn t;
          t = new();
          t.units = driven;
          t.cycle = vif.cycle;
          returned += driven;
          transfers++;
          if (first_transfer_cycle < 0) first_transfer_cycle = vif.cycle;
          foreach (observers[i]) observers[i].on_credit(t);
        end else begin
          pending += driven;
        end
        driven = 0;
      end
      if (!vif.rst_n) reset_state();

      // Queue each egress beat for the MAC, with the wire overhead on the first
      if (vif.rst_n && vif.m_tvalid && vif.m_tready) begin
        mac_queue.push_back(4 * ($countones(vif.m_tkeep) + (in_packet ? 0 : WIRE_OVERHEAD_BYTES)));
        mac_last.push_back(vif.m_tlast);
        in_packet = !vif.m_tlast;
      end

      // Drain at line rate, one unit per beat sent, or all of a packet's units once its last
      // byte has left the wire
      if (drain == DRAIN_FAST) begin
        pending += mac_queue.size();
        mac_queue.delete();
        mac_last.delete();
      end else if (drain == DRAIN_PACKET) begin
        if (mac_queue.size() == 0) budget = 0;
        else if (!wire_stopped) budget += LINE_QBYTES_PER_CYCLE;
        while (mac_queue.size() != 0 && budget >= mac_queue[0]) begin
          budget -= mac_queue.pop_front();
          wire_units++;
          if (mac_last.pop_front()) begin
            pending += wire_units;
            wire_units = 0;
            packet_returns++;
          end
        end
      end else if (mac_queue.size() == 0) begin
        budget = 0;
      end else begin
        budget += LINE_QBYTES_PER_CYCLE;
        while (mac_queue.size() != 0 && budget >= mac_queue[0]) begin
          budget -= mac_queue.pop_front();
          void'(mac_last.pop_front());
          pending++;
        end
      end

      // Offer a transfer for the next cycle
      if (pending != 0 && (burst == 0 || pending >= burst || mac_queue.size() == 0) &&
          !(gap_pct != 0 && $urandom_range(99) < gap_pct)) begin
        driven = pending > max_units ? max_units : pending;
        pending -= driven;
        vif.credit_valid <= 1;
        vif.credit_units <= CREDIT_UNITS_W'(driven);
      end else begin
        vif.credit_valid <= 0;
        vif.credit_units <= CREDIT_UNITS_W'($urandom);
      end
    endfunction
  endclass

  // APB4 master
  class gk_apb_master;
    gk_vif vif;
    gk_observer observers[$];
    gk_apb_txn queue[$];
    // Idle cycles between accesses, drawn up to this many
    int unsigned idle_max = 2;
    int unsigned wait_limit = 100000;
    int unsigned completed;

    function new(gk_vif vif);
      this.vif = vif;
    endfunction

    task run();
      vif.psel <= 0;
      vif.penable <= 0;
      vif.pwrite <= 0;
      vif.pprot <= 0;
      forever begin
        gk_apb_txn t;
        @(posedge vif.clk);
        if (queue.size() == 0) continue;
        t = queue[0];
        transfer(t);
        void'(queue.pop_front());
        t.done = 1;
        completed++;
        foreach (observers[i]) observers[i].on_apb(t);
        repeat ($urandom_range(idle_max)) @(posedge vif.clk);
      end
    endtask

    // Setup phase restarts while rst_n is low, so an access can land in cycle 0
    task transfer(gk_apb_txn t);
      int unsigned waits;
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= t.write;
      vif.paddr <= t.addr;
      vif.pwdata <= t.write ? t.wdata : 32'($urandom);
      vif.pstrb <= t.write ? t.strb : 4'h0;
      vif.pprot <= 3'($urandom);
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) continue;
        vif.penable <= 1;
        waits = 0;
        do begin
          @(posedge vif.clk);
          waits++;
        end while (vif.rst_n && !vif.pready && waits < wait_limit);
        if (!vif.rst_n) begin
          vif.penable <= 0;
          continue;
        end
        break;
      end
      if (waits >= wait_limit)
        gk_log::error($sformatf("APB access to %04x got no pready in %0d cycles", t.addr, waits));
      t.rdata = vif.prdata;
      t.slverr = vif.pslverr;
      t.cycle = vif.cycle;
      t.wait_states = waits - 1;
      vif.psel <= 0;
      vif.penable <= 0;
    endtask

    function gk_apb_txn post(bit write, bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] wdata,
                             bit [3:0] strb = 4'hf);
      gk_apb_txn t;
      t = new();
      t.write = write;
      t.addr = addr;
      t.wdata = wdata;
      t.strb = strb;
      queue.push_back(t);
      return t;
    endfunction

    task write(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] data, output bit slverr);
      gk_apb_txn t;
      t = post(1, addr, data);
      wait (t.done);
      slverr = t.slverr;
    endtask

    task read(bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] data, output bit slverr);
      gk_apb_txn t;
      t = post(0, addr, 0, 4'h0);
      wait (t.done);
      data = t.rdata;
      slverr = t.slverr;
    endtask
  endclass

  // Egress rate and credit checks from port behaviour
  //
  // An idle cycle counts against the block when no beat moves although the sink is
  // ready, the credits held cover the next packet to start, and the block holds a
  // packet that will leave and has been inside for at least the shortest transit
  // time of the run. Packets held are counted after the run, from the ingress last
  // cycle of every packet that left.
  class gk_egress_meter;
    gk_vif vif;
    longint credits;
    bit in_packet;
    longint unsigned violations;
    bit measuring;
    longint window_start;
    longint window_end;

    // Idle cycles since the last start, each with the credits held then
    longint gap_cycle[$];
    longint gap_credit[$];
    // Idle cycles where the credits covered the next start
    longint candidates[$];
    longint unsigned idle_mid_packet;
    longint unsigned beats;
    longint unsigned starts;
    longint unsigned idle_run;
    longint unsigned max_idle_run;

    // Transit records of every packet that left since the last reset
    longint start_cycles[$];
    longint ingress_last[$];
    longint min_transit;

    // Results of evaluate(), with the cycle of every idle beat counted
    longint unsigned idle_with_credit;
    longint unsigned credit_cycles;
    longint idle_cycles[$];
    longint mid_idle_cycles[$];

    // Cycles from a credit transfer to the first start it can pay for
    int unsigned credit_delay = 1;
    longint recent_units[$];

    function new(gk_vif vif);
      this.vif = vif;
      min_transit = -1;
    endfunction

    function void reset_state();
      credits = 0;
      in_packet = 0;
      recent_units.delete();
      gap_cycle.delete();
      gap_credit.delete();
      start_cycles.delete();
      ingress_last.delete();
      candidates.delete();
    endfunction

    // Record a packet that left, with its ingress tlast and egress first cycles
    function void transit(longint in_last, longint out_first);
      ingress_last.push_back(in_last);
      if (min_transit < 0 || out_first - in_last < min_transit) min_transit = out_first - in_last;
    endfunction

    task run();
      reset_state();
      forever begin
        @(posedge vif.clk);
        step();
      end
    endtask

    function void step();
      bit beat;
      bit open_window;
      if (!vif.rst_n) begin
        reset_state();
        return;
      end
      beat = vif.m_tvalid && vif.m_tready;
      open_window = measuring;

      // Check the start against credits returned in earlier cycles
      if (beat && !in_packet) begin
        int unsigned need;
        gk_tuser_out_t tu;
        tu = vif.m_tuser;
        need = beats_for_len(tu.length);
        if (credits < need) begin
          violations++;
          gk_log::error($sformatf("egress packet of %0d beats started at cycle %0d with %0d credits",
                                  need, vif.cycle, credits));
        end
        credits -= need;
        start_cycles.push_back(vif.cycle);
        foreach (gap_credit[i]) if (gap_credit[i] >= need) candidates.push_back(gap_cycle[i]);
        gap_cycle.delete();
        gap_credit.delete();
        if (open_window) starts++;
      end

      // Sort the cycle
      if (beat) begin
        if (open_window) beats++;
        if (idle_run > max_idle_run && open_window) max_idle_run = idle_run;
        idle_run = 0;
      end else if (in_packet) begin
        if (vif.m_tready && open_window) begin
          idle_mid_packet++;
          mid_idle_cycles.push_back(vif.cycle);
        end
        idle_run++;
      end else begin
        if (vif.m_tready && open_window) begin
          longint usable;
          usable = credits;
          foreach (recent_units[i]) usable -= recent_units[i];
          gap_cycle.push_back(vif.cycle);
          gap_credit.push_back(usable);
        end
        idle_run++;
      end
      if (beat) in_packet = !vif.m_tlast;

      if (vif.credit_valid) credits += vif.credit_units;

      // Keep the units still on their way through the block's credit path
      recent_units.push_back(vif.credit_valid ? vif.credit_units : 0);
      while (recent_units.size() > credit_delay - 1) void'(recent_units.pop_front());
    endfunction

    function void start_window();
      idle_mid_packet = 0;
      beats = 0;
      starts = 0;
      idle_run = 0;
      max_idle_run = 0;
      mid_idle_cycles.delete();
      candidates.delete();
      gap_cycle.delete();
      gap_credit.delete();
      window_start = vif.cycle;
      measuring = 1;
    endfunction

    function void stop_window();
      measuring = 0;
      window_end = vif.cycle;
    endfunction

    // Count candidate cycles in which the block held a packet ready to leave
    function void evaluate();
      longint arrivals[$];
      int unsigned ai;
      int unsigned si;
      arrivals = ingress_last;
      arrivals.sort();
      ai = 0;
      si = 0;
      idle_with_credit = 0;
      idle_cycles.delete();
      foreach (candidates[i]) begin
        longint c;
        c = candidates[i];
        while (ai < arrivals.size() && arrivals[ai] + min_transit <= c) ai++;
        while (si < start_cycles.size() && start_cycles[si] < c) si++;
        if (ai > si) begin
          idle_with_credit++;
          idle_cycles.push_back(c);
          gk_log::debug($sformatf("idle cycle %0d with %0d packets ready", c, ai - si));
        end
      end
      credit_cycles = beats + idle_mid_packet + idle_with_credit;
    endfunction

    function longint unsigned idle_beats();
      return idle_with_credit + idle_mid_packet;
    endfunction
  endclass

  // Byte and field checks that need no model
  class gk_port_checker extends gk_observer;
    gk_packet pending[int unsigned][$];
    // Ingress records of the packets that left, in egress order
    gk_packet delivered[$];
    int unsigned errors;
    int unsigned ingress_count;
    int unsigned egress_count;
    int unsigned parse_drops;
    bit in_order;
    // Loopback benches pass malformed frames through
    bit ignore_expected;
    gk_egress_meter meter;

    function void on_reset(longint cycle);
      pending.delete();
      delivered.delete();
    endfunction

    function void on_ingress(gk_packet p);
      ingress_count++;
      if (p.expected_drop != DROP_NONE) parse_drops++;
      pending[p.flow].push_back(p);
    endfunction

    // Match the packet to one offered on its flow
    function void on_egress(gk_packet p);
      int match;
      egress_count++;
      match = -1;
      if (pending.exists(p.flow)) begin
        foreach (pending[p.flow][i]) begin
          if (pending[p.flow][i].data == p.data) begin
            match = i;
            break;
          end
          if (in_order) break;
        end
      end
      if (match < 0) begin
        fail($sformatf("egress packet flow %0d slice %0d len %0d at cycle %0d matches no ingress packet%s",
                       p.flow, p.slice, p.length, p.first_cycle, in_order ? " in order" : ""));
        return;
      end
      begin
        gk_packet q;
        q = pending[p.flow][match];
        pending[p.flow].delete(match);
        if (meter != null) meter.transit(q.last_cycle, p.first_cycle);
        delivered.push_back(q);
        p.id = q.id;
        p.tag = q.tag;
        if (q.expected_drop != DROP_NONE && !ignore_expected)
          fail($sformatf("packet %0d (%s) expected as %s left the block", q.id, q.tag,
                         q.expected_drop.name()));
        if (p.slice != q.slice || p.cls != q.cls || p.length != q.length)
          fail($sformatf("packet %0d egress tuser slice %0d cls %0d len %0d, ingress %0d %0d %0d",
                         q.id, p.slice, p.cls, p.length, q.slice, q.cls, q.length));
      end
    endfunction

    function void on_apb(gk_apb_txn t);
    endfunction

    function void on_credit(gk_credit_txn t);
    endfunction

    function void final_check();
    endfunction

    // Errors go through gk_log, so none are added again here
    function int unsigned error_count();
      return 0;
    endfunction

    function void fail(string msg);
      errors++;
      gk_log::error(msg);
    endfunction

    // Packets offered and never sent, for tests that expect no drops
    function int unsigned undelivered(bit report);
      int unsigned count;
      count = 0;
      foreach (pending[f]) foreach (pending[f][i])
        if (pending[f][i].expected_drop == DROP_NONE && !pending[f][i].may_drop) begin
        count++;
        if (report && count <= 5)
          gk_log::error($sformatf("packet never left the block: %s", pending[f][i].sprint()));
      end
      return count;
    endfunction
  endclass

  // Ingress and egress captures
  class gk_capture extends gk_observer;
    gk_pcap ingress;
    gk_pcap egress;

    function bit open(string prefix);
      ingress = new();
      egress = new();
      return ingress.open({prefix, "_ingress.pcap"}) && egress.open({prefix, "_egress.pcap"});
    endfunction

    function void close();
      ingress.close();
      egress.close();
    endfunction

    // Frames with keep faults are left out, their bytes are not the frame
    function void on_ingress(gk_packet p);
      if (p.keep.size() == 0) ingress.write(p, p.first_cycle);
    endfunction

    function void on_egress(gk_packet p);
      egress.write(p, p.first_cycle);
    endfunction

    function void on_reset(longint cycle);
    endfunction

    function void on_apb(gk_apb_txn t);
    endfunction

    function void on_credit(gk_credit_txn t);
    endfunction

    function void final_check();
    endfunction

    function int unsigned error_count();
      return 0;
    endfunction
  endclass

  // Environment
  class gk_env;
    gk_vif vif;
    gk_axis_source source;
    gk_in_monitor in_monitor;
    gk_out_monitor out_monitor;
    gk_axis_sink sink;
    gk_credit_model credit;
    gk_apb_master apb;
    gk_egress_meter meter;
    gk_port_checker ports;
    gk_observer observers[$];
    gk_capture cap;
    int unsigned resets;

    function new(gk_vif vif);
      this.vif = vif;
      source = new(vif);
      in_monitor = new(vif, source);
      out_monitor = new(vif);
      sink = new(vif);
      credit = new(vif);
      apb = new(vif);
      meter = new(vif);
      ports = new();
      ports.meter = meter;
      add_observer(ports);
    endfunction

    function void add_observer(gk_observer o);
      observers.push_back(o);
      in_monitor.observers.push_back(o);
      out_monitor.observers.push_back(o);
      credit.observers.push_back(o);
      apb.observers.push_back(o);
    endfunction

    // Write both captures for the byte check in scapy
    function void capture(string prefix);
      gk_capture cap;
      cap = new();
      if (cap.open(prefix)) add_observer(cap);
      this.cap = cap;
    endfunction

    // Give rst_n a falling edge, the flops have random initial state
    task start();
      vif.rst_n <= 1;
      #100;
      vif.rst_n <= 0;
      fork
        source.run();
        in_monitor.run();
        out_monitor.run();
        sink.run();
        credit.run();
        apb.run();
        meter.run();
      join_none
    endtask

    // Assert reset off the clock edge, release it on an edge
    task reset(int unsigned cycles = 8);
      @(negedge vif.clk);
      #1;
      vif.rst_n <= 0;
      source.reset_state();
      repeat (cycles) @(posedge vif.clk);
      vif.rst_n <= 1;
      resets++;
      // Cycle numbers restart, so the reset happens at cycle 0 of the new count
      foreach (observers[i]) observers[i].on_reset(0);
    endtask

    task wait_cycles(longint unsigned n);
      repeat (n) @(posedge vif.clk);
    endtask

    // Wait until the source is empty and egress has been quiet for a while
    task drain(int unsigned quiet = 2000, longint unsigned limit = 5000000);
      longint unsigned waited;
      longint start;
      waited = 0;
      while (!source.idle() && waited < limit) begin
        @(posedge vif.clk);
        waited++;
        if (waited % 20000 == 0)
          $display("[%0d] %0d packets in, %0d out, %0d waiting", vif.cycle, in_monitor.packets,
                   out_monitor.packets, source.queue.size());
      end
      // Count the quiet time from the later of the last beat and the start of the drain
      start = vif.cycle;
      while (waited < limit) begin
        longint since;
        @(posedge vif.clk);
        waited++;
        since = out_monitor.last_beat_cycle > start ? out_monitor.last_beat_cycle : start;
        if (vif.cycle - since > quiet) break;
        if (waited % 20000 == 0)
          $display("[%0d] draining, %0d packets in, %0d out", vif.cycle, in_monitor.packets,
                   out_monitor.packets);
      end
      if (waited >= limit) gk_log::error($sformatf("drain did not finish in %0d cycles", limit));
    endtask

    function int unsigned errors();
      int unsigned total;
      total = gk_log::errors;
      return total;
    endfunction

    function void final_checks();
      foreach (observers[i]) observers[i].final_check();
      foreach (observers[i])
        if (observers[i].error_count() != 0 && observers[i] != ports)
          gk_log::info($sformatf("observer %0d reports %0d errors", i, observers[i].error_count()));
      if (cap != null) cap.close();
    endfunction
  endclass

endpackage
