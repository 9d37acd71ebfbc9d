// Packets, flow keys and stream agents

package mzp_pkt_pkg;

  import mzp_pkg::*;

  typedef byte unsigned bytes_t[$];

  localparam int unsigned PROTO_ICMP = 1;
  localparam int unsigned PROTO_TCP = 6;
  localparam int unsigned PROTO_UDP = 17;
  localparam int unsigned PROTO_ICMP6 = 58;
  localparam int unsigned CRC_POLY = 32'h04C1_1DB7;

  // Add one byte to a CRC-32 without reflection
  function automatic logic [31:0] crc32_byte(logic [31:0] crc, byte unsigned value);
    crc = crc ^ (32'(value) << 24);
    for (int i = 0; i < 8; i++) begin
      crc = crc[31] ? ((crc << 1) ^ CRC_POLY) : (crc << 1);
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc32(bytes_t data);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (data[i]) crc = crc32_byte(crc, data[i]);
    return crc;
  endfunction

  // Fields of a datagram as the specification reads them
  typedef struct {
    int unsigned version;
    int unsigned ip_len;
    int unsigned hdr_len;
    int unsigned dscp;
    int unsigned proto;
    int unsigned sport;
    int unsigned dport;
    bit ports_valid;
    bit later_fragment;
    logic [127:0] src;
    logic [127:0] dst;
  } ip_info_t;

  class mzp_packet;
    bytes_t data;
    int unsigned id;
    int unsigned in_if;
    int unsigned abort_beat;
    bit abort;
    int unsigned cut_beat;
    bit cut;
    string kind;
    longint unsigned done_cycle;

    // Prediction, filled in by the reference model
    int unsigned out_port;
    int unsigned out_if;
    int unsigned cls;
    string flow;

    function new();
      abort_beat = 0;
      abort = 1'b0;
      cut_beat = 0;
      cut = 1'b0;
      kind = "";
      flow = "";
    endfunction

    function mzp_packet copy();
      mzp_packet other;
      other = new();
      other.data = data;
      other.id = id;
      other.in_if = in_if;
      other.abort_beat = abort_beat;
      other.abort = abort;
      other.cut_beat = cut_beat;
      other.cut = cut;
      other.kind = kind;
      other.out_port = out_port;
      other.out_if = out_if;
      other.cls = cls;
      other.flow = flow;
      return other;
    endfunction

    function int unsigned size();
      return data.size();
    endfunction

    function int unsigned get16(int unsigned at);
      if (at + 1 >= data.size()) return 0;
      return (int'(data[at]) << 8) | int'(data[at+1]);
    endfunction

    function void put16(int unsigned at, int unsigned value);
      data[at]   = byte'(value >> 8);
      data[at+1] = byte'(value);
    endfunction

    function int unsigned version();
      return (data.size() > 0) ? int'(data[0] >> 4) : 0;
    endfunction

    // Parse the IP header and the upper-layer ports
    function ip_info_t info();
      ip_info_t result;
      int unsigned at;
      int unsigned next;
      bit done;
      result = '{default: 0};
      result.version = version();
      if (result.version == 4 && data.size() >= 20) begin
        result.hdr_len = int'(data[0] & 8'h0F) * 4;
        result.ip_len = get16(2);
        result.dscp = int'(data[1] >> 2);
        result.proto = data[9];
        result.later_fragment = (get16(6) & 16'h1FFF) != 0;
        for (int i = 0; i < 4; i++) begin
          result.src[127-8*i-:8] = data[12+i];
          result.dst[127-8*i-:8] = data[16+i];
        end
        at = result.hdr_len;
      end else if (result.version == 6 && data.size() >= 40) begin
        result.hdr_len = 40;
        result.ip_len = 40 + get16(4);
        result.dscp = int'(((data[0] & 8'h0F) << 2) | (data[1] >> 6));
        for (int i = 0; i < 16; i++) begin
          result.src[127-8*i-:8] = data[8+i];
          result.dst[127-8*i-:8] = data[24+i];
        end

        // Skip the common extension headers
        next = data[6];
        at   = 40;
        done = 1'b0;
        while (!done && at + 8 <= data.size() && at < HDR_BYTES) begin
          case (next)
            0, 43, 60: begin
              next = data[at];
              at += (int'(data[at+1]) + 1) * 8;
            end
            44: begin
              if ((get16(at + 2) & 16'hFFF8) != 0) result.later_fragment = 1'b1;
              next = data[at];
              at += 8;
            end
            default: done = 1'b1;
          endcase
        end
        result.proto = next;
      end
      if ((result.proto == PROTO_TCP || result.proto == PROTO_UDP) && !result.later_fragment &&
          at + 4 <= data.size()) begin
        result.ports_valid = 1'b1;
        result.sport = get16(at);
        result.dport = get16(at + 2);
      end
      return result;
    endfunction

    // Flow key bytes in the order of the flow hash
    function bytes_t flow_key();
      bytes_t key;
      ip_info_t ip;
      int unsigned addr_bytes;
      ip = info();
      addr_bytes = (ip.version == 4) ? 4 : 16;
      for (int i = 0; i < addr_bytes; i++) key.push_back(ip.src[127-8*i-:8]);
      for (int i = 0; i < addr_bytes; i++) key.push_back(ip.dst[127-8*i-:8]);
      key.push_back(byte'(ip.proto));
      key.push_back(byte'(ip.ports_valid ? ip.sport >> 8 : 0));
      key.push_back(byte'(ip.ports_valid ? ip.sport : 0));
      key.push_back(byte'(ip.ports_valid ? ip.dport >> 8 : 0));
      key.push_back(byte'(ip.ports_valid ? ip.dport : 0));
      return key;
    endfunction

    function int unsigned flow_hash();
      return int'(crc32(flow_key()) & 32'hFFF);
    endfunction

    function string key_string();
      bytes_t key;
      string  text;
      key  = flow_key();
      text = "";
      foreach (key[i]) text = {text, $sformatf("%02x", key[i])};
      return text;
    endfunction

    function int unsigned ipv4_checksum();
      int unsigned sum;
      int unsigned hdr_len;
      hdr_len = int'(data[0] & 8'h0F) * 4;
      sum = 0;
      for (int i = 0; i < hdr_len; i += 2) begin
        if (i != 10) sum += get16(i);
      end
      while (sum >> 16 != 0) sum = (sum & 16'hFFFF) + (sum >> 16);
      return (~sum) & 16'hFFFF;
    endfunction

    // Rewrite the length fields and the IPv4 checksum after a change
    function void fix_lengths();
      if (version() == 4) begin
        put16(2, data.size());
        put16(10, ipv4_checksum());
      end else if (version() == 6) begin
        put16(4, data.size() - 40);
      end
      fix_udp_length();
    endfunction

    function void fix_udp_length();
      ip_info_t ip;
      ip = info();
      if (ip.proto == PROTO_UDP && ip.ports_valid && ip.hdr_len + 6 <= data.size()) begin
        put16(ip.hdr_len + 4, data.size() - ip.hdr_len);
      end
    endfunction

    function bit ipv4_checksum_ok();
      return get16(10) == ipv4_checksum();
    endfunction

    // Grow or cut the payload to a new datagram size
    function void resize(int unsigned bytes, int unsigned seed);
      while (data.size() > bytes) void'(data.pop_back());
      while (data.size() < bytes) data.push_back(byte'(seed + data.size() * 7));
    endfunction

    // Place the packet number in the last four payload bytes
    function void stamp(int unsigned number);
      int unsigned at;
      id = number;
      at = data.size() - 4;
      for (int i = 0; i < 4; i++) data[at+i] = byte'(number >> (24 - 8 * i));
    endfunction

    function int unsigned read_stamp();
      int unsigned at;
      int unsigned number;
      number = 0;
      if (data.size() < 4) return 32'hFFFF_FFFF;
      at = data.size() - 4;
      for (int i = 0; i < 4; i++) number = (number << 8) | int'(data[at+i]);
      return number;
    endfunction

    function string describe();
      ip_info_t ip;
      ip = info();
      return $sformatf(
          "packet %0d (%s, IPv%0d, %0d bytes, proto %0d, if %0d)",
          id,
          kind,
          ip.version,
          data.size(),
          ip.proto,
          in_if
      );
    endfunction
  endclass

  // Read a template written as hex bytes, one or more to a line, '#' starts a comment
  function automatic bit read_hex_file(string path, ref bytes_t data);
    int fd;
    string line;
    int value;
    int at;
    data.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      at = 0;
      while (at + 1 < line.len()) begin
        if (line[at] == "#") break;
        if (line[at] == " " || line[at] == "\n" || line[at] == "\t" || line[at] == 8'd13) begin
          at++;
        end else begin
          if ($sscanf(line.substr(at, at + 1), "%h", value) != 1) break;
          data.push_back(byte'(value));
          at += 2;
        end
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Raw IP capture file of the line egress
  class mzp_pcap_writer;
    int fd;
    int unsigned count;

    function new(string path);
      count = 0;
      fd = $fopen(path, "wb");
      if (fd == 0) begin
        $display("ERROR pcap: cannot open %s", path);
        return;
      end
      put32(32'hA1B2_C3D4);
      put16(2);
      put16(4);
      put32(0);
      put32(0);
      put32(65535);
      put32(101);
    endfunction

    function void put_byte(byte unsigned value);
      $fwrite(fd, "%c", value);
    endfunction

    function void put16(int unsigned value);
      put_byte(byte'(value));
      put_byte(byte'(value >> 8));
    endfunction

    function void put32(int unsigned value);
      for (int i = 0; i < 4; i++) put_byte(byte'(value >> (8 * i)));
    endfunction

    function void write(mzp_packet pkt, longint unsigned cycle);
      longint unsigned ns;
      if (fd == 0) return;
      ns = cycle * 125 / 10;
      put32(int'(ns / 1000000000));
      put32(int'((ns % 1000000000) / 1000));
      put32(pkt.size());
      put32(pkt.size());
      foreach (pkt.data[i]) put_byte(pkt.data[i]);
      count++;
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

  // Receiver of whole packets from a monitor
  virtual class mzp_pkt_sink;
    pure virtual function void take(mzp_packet pkt, bit tuser, longint unsigned cycle);
  endclass

  // Packet transmitter onto an AXI4-Stream port, interleaving per interface beat by beat
  class mzp_axis_source #(
      int unsigned DATA_W = 256,
      int unsigned ID_W   = 8
  );
    localparam int unsigned BYTES = DATA_W / 8;
    typedef virtual mzp_axis_if #(
        .DATA_W(DATA_W),
        .ID_W  (ID_W)
    ) vif_t;

    vif_t vif;
    string name;
    mzp_packet pending[$];
    mzp_packet active[int unsigned];
    int unsigned offset[int unsigned];
    int unsigned beat_index[int unsigned];
    int unsigned interleave_pct;
    int unsigned idle_pct;
    int unsigned max_active;
    real bytes_per_cycle;
    real budget;
    bit holding;
    int unsigned held_if;
    longint unsigned cycle;
    int unsigned sent_packets;
    int unsigned sent_bytes;
    int unsigned beats;
    mzp_packet lost[$];
    mzp_packet accepted[$];
    longint unsigned first_cycle;
    longint unsigned last_cycle;

    function new(vif_t vif, string name);
      this.vif = vif;
      this.name = name;
      interleave_pct = 50;
      idle_pct = 0;
      max_active = 8;
      bytes_per_cycle = 0.0;
      budget = 0.0;
      holding = 1'b0;
      cycle = 0;
      sent_packets = 0;
      sent_bytes = 0;
      beats = 0;
      first_cycle = 0;
      last_cycle = 0;
    endfunction

    function void send(mzp_packet pkt);
      pending.push_back(pkt);
    endfunction

    function bit idle();
      return pending.size() == 0 && active.num() == 0;
    endfunction

    function void drive_idle();
      vif.tvalid <= 1'b0;
      vif.tdata  <= '0;
      vif.tkeep  <= '0;
      vif.tlast  <= 1'b0;
      vif.tid    <= '0;
      vif.tuser  <= 1'b0;
    endfunction

    // Drop the packets in progress, which a reset cuts
    function void abandon();
      foreach (active[key]) lost.push_back(active[key]);
      active.delete();
      offset.delete();
      beat_index.delete();
      holding = 1'b0;
    endfunction

    task run();
      fork
        main_loop();
      join_none
    endtask

    task automatic main_loop();
      bit taken;
      drive_idle();
      forever begin
        @(negedge vif.clk);
        taken = vif.tvalid && vif.tready && vif.rst_n;
        @(posedge vif.clk);
        #1;
        cycle++;
        if (!vif.rst_n) begin
          abandon();
          drive_idle();
          continue;
        end
        if (taken) advance();
        open_packets();
        present();
      end
    endtask

    // Move past the beat taken at the last edge
    function void advance();
      mzp_packet pkt;
      pkt = active[held_if];
      beats++;
      last_cycle = cycle;
      if (offset[held_if] == 0 && beat_index[held_if] == 0) accepted.push_back(pkt);
      offset[held_if] += BYTES;
      beat_index[held_if]++;

      // A cut packet stops after its cut beat, without tlast
      if (offset[held_if] >= pkt.size() || (pkt.cut && beat_index[held_if] > pkt.cut_beat)) begin
        pkt.done_cycle = cycle;
        sent_packets++;
        sent_bytes += pkt.size();
        active.delete(held_if);
        offset.delete(held_if);
        beat_index.delete(held_if);
      end
      holding = 1'b0;
    endfunction

    // Start the next packets whose interface is free, within the rate
    function void open_packets();
      if (bytes_per_cycle > 0.0) begin
        budget += bytes_per_cycle;
        if (budget > 4096.0) budget = 4096.0;
      end
      while (pending.size() > 0 && active.num() < max_active && !active.exists(
          pending[0].in_if
      ) && (bytes_per_cycle == 0.0 || budget >= 0.0)) begin
        mzp_packet pkt;
        pkt = pending.pop_front();
        if (first_cycle == 0) first_cycle = cycle;
        active[pkt.in_if] = pkt;
        offset[pkt.in_if] = 0;
        beat_index[pkt.in_if] = 0;
        if (bytes_per_cycle > 0.0) budget -= real'(pkt.size());
      end
    endfunction

    function void present();
      int unsigned choices[$];
      int unsigned key;
      mzp_packet pkt;
      logic [DATA_W-1:0] data;
      logic [DATA_W/8-1:0] keep;
      int unsigned at;
      if (!holding) begin
        if (active.num() == 0 || $urandom_range(99, 0) < idle_pct) begin
          drive_idle();
          return;
        end
        foreach (active[k]) choices.push_back(k);
        if (beat_index.exists(
                held_if
            ) && active.exists(
                held_if
            ) && $urandom_range(
                99, 0
            ) >= interleave_pct) begin
          key = held_if;
        end else begin
          key = choices[$urandom_range(choices.size()-1, 0)];
        end
        held_if = key;
        holding = 1'b1;
      end
      pkt  = active[held_if];
      at   = offset[held_if];
      data = '0;
      keep = '0;
      for (int i = 0; i < BYTES; i++) begin
        if (at + i < pkt.size()) begin
          data[8*i+:8] = pkt.data[at+i];
          keep[i] = 1'b1;
        end
      end
      vif.tvalid <= 1'b1;
      vif.tdata  <= data;
      vif.tkeep  <= keep;
      vif.tlast  <= (at + BYTES >= pkt.size()) && !pkt.cut;
      vif.tid    <= ID_W'(pkt.in_if);
      vif.tuser  <= pkt.abort && (beat_index[held_if] == pkt.abort_beat);
    endfunction
  endclass

  // Packet receiver on an AXI4-Stream port with random backpressure
  class mzp_axis_sink #(
      int unsigned DATA_W = 256,
      int unsigned ID_W   = 8
  );
    localparam int unsigned BYTES = DATA_W / 8;
    typedef virtual mzp_axis_if #(
        .DATA_W(DATA_W),
        .ID_W  (ID_W)
    ) vif_t;

    vif_t vif;
    string name;
    mzp_pkt_sink sink;
    int unsigned ready_pct;
    bytes_t bytes;
    bit in_packet;
    bit user;
    int unsigned tid;
    longint unsigned cycle;
    int unsigned packets;
    int unsigned beats;
    int unsigned cut_packets;
    int unsigned errors;

    function new(vif_t vif, string name, mzp_pkt_sink sink);
      this.vif = vif;
      this.name = name;
      this.sink = sink;
      ready_pct = 100;
      in_packet = 1'b0;
      cycle = 0;
      packets = 0;
      beats = 0;
      cut_packets = 0;
      errors = 0;
    endfunction

    task run();
      fork
        main_loop();
      join_none
    endtask

    task automatic main_loop();
      vif.tready <= 1'b0;
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          if (in_packet) cut_packets++;
          in_packet = 1'b0;
          bytes.delete();
        end else if (vif.tvalid && vif.tready) begin
          take_beat();
        end
        @(posedge vif.clk);
        #1;
        cycle++;
        vif.tready <= vif.rst_n && ($urandom_range(99, 0) < ready_pct);
      end
    endtask

    function void take_beat();
      mzp_packet pkt;
      beats++;
      if (!in_packet) begin
        tid = int'(vif.tid);
        user = 1'b0;
        in_packet = 1'b1;
      end else if (int'(vif.tid) != tid) begin
        $display("ERROR %s: tid changed from %0d to %0d inside a packet", name, tid, vif.tid);
        errors++;
      end
      for (int i = 0; i < BYTES; i++) begin
        if (vif.tkeep[i]) bytes.push_back(vif.tdata[8*i+:8]);
      end
      user |= vif.tuser;
      if (vif.tuser && !vif.tlast) begin
        $display("ERROR %s: tuser on a beat other than the last", name);
        errors++;
      end
      if (vif.tlast) begin
        pkt = new();
        pkt.data = bytes;
        pkt.out_if = tid;
        bytes.delete();
        in_packet = 1'b0;
        packets++;
        sink.take(pkt, user, cycle);
      end
    endfunction
  endclass

  // AXI4-Lite register master
  class mzp_axil_master;
    virtual mzp_axil_if vif;
    int unsigned timeout;
    int unsigned accesses;

    function new(virtual mzp_axil_if vif);
      this.vif = vif;
      timeout  = 1000;
      accesses = 0;
    endfunction

    function void drive_idle();
      vif.awvalid <= 1'b0;
      vif.awaddr  <= '0;
      vif.wvalid  <= 1'b0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
      vif.bready  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.araddr  <= '0;
      vif.rready  <= 1'b0;
    endfunction

    // Present the read address now, and return at the edge that takes it
    task automatic read_start(input logic [15:0] addr, output int unsigned edges);
      vif.araddr  <= addr;
      vif.arvalid <= 1'b1;
      vif.rready  <= 1'b1;
      edges = 0;
      forever begin
        @(negedge vif.clk);
        if (vif.arvalid && vif.arready) break;
        @(posedge vif.clk);
        edges++;
        if (edges > timeout) break;
      end
      @(posedge vif.clk);
      edges++;
      #1;
      vif.arvalid <= 1'b0;
    endtask

    task automatic read_finish(output logic [31:0] data, output logic [1:0] resp, output bit ok);
      int unsigned waited;
      waited = 0;
      ok = 1'b0;
      data = '0;
      resp = 2'b11;
      forever begin
        @(negedge vif.clk);
        if (vif.rvalid && vif.rready) begin
          data = vif.rdata;
          resp = vif.rresp;
          ok   = 1'b1;
          break;
        end
        @(posedge vif.clk);
        if (++waited > timeout) break;
      end
      @(posedge vif.clk);
      #1;
      vif.rready <= 1'b0;
      accesses++;
    endtask

    task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      int unsigned edges;
      bit ok;
      read_start(addr, edges);
      if (edges > timeout) begin
        $display("axil: read of 0x%04x not accepted in %0d cycles", addr, timeout);
        resp = 2'b11;
        data = '0;
        vif.rready <= 1'b0;
        return;
      end
      read_finish(data, resp, ok);
      if (!ok) $display("axil: read of 0x%04x got no response", addr);
    endtask

    task automatic write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp,
                         input logic [3:0] strb = 4'hF);
      bit aw_done;
      bit w_done;
      int unsigned waited;
      vif.awaddr  <= addr;
      vif.awvalid <= 1'b1;
      vif.wdata   <= data;
      vif.wstrb   <= strb;
      vif.wvalid  <= 1'b1;
      vif.bready  <= 1'b1;
      aw_done = 1'b0;
      w_done = 1'b0;
      waited = 0;
      resp = 2'b11;
      while (!(aw_done && w_done)) begin
        @(negedge vif.clk);
        if (vif.awvalid && vif.awready) aw_done = 1'b1;
        if (vif.wvalid && vif.wready) w_done = 1'b1;
        @(posedge vif.clk);
        #1;
        if (aw_done) vif.awvalid <= 1'b0;
        if (w_done) vif.wvalid <= 1'b0;
        if (++waited > timeout) begin
          $display("axil: write of 0x%04x not accepted", addr);
          drive_idle();
          return;
        end
      end
      waited = 0;
      forever begin
        @(negedge vif.clk);
        if (vif.bvalid && vif.bready) begin
          resp = vif.bresp;
          break;
        end
        @(posedge vif.clk);
        if (++waited > timeout) begin
          $display("axil: write of 0x%04x got no response", addr);
          break;
        end
      end
      @(posedge vif.clk);
      #1;
      vif.bready <= 1'b0;
      accesses++;
    endtask
  endclass

endpackage
