// Fabric model of the other switch ports

typedef struct {
  logic [CELL_HDR_W-1:0] hdr;
  logic [CELL_DATA_W-1:0] data;
  int unsigned weight;
} cell_t;

// Unpacking state of one (destination, class) stream from the block
typedef struct {
  bit seq_valid;
  int unsigned seq;
  bit open;
  bytes_t bytes;
  int unsigned need;
  bit bad;
} rx_stream_t;

virtual class mzp_fab_sink;
  pure virtual function void take_cell_packet(int unsigned dst, mzp_ih_t ih, mzp_packet pkt,
                                              bit bad, longint unsigned cycle);
  pure virtual function void fabric_error(string text);
endclass

class mzp_fabric_model;
  virtual mzp_fab_if vif;
  mzp_fab_sink sink;
  int unsigned num_ports;
  int unsigned own_port;

  // Toward the block
  mzp_packet pending[int unsigned][$];
  mzp_ih_t pending_ih[int unsigned][$];
  cell_t cells[$];
  int unsigned cell_keys[$];
  int unsigned tx_seq[int unsigned];
  int unsigned rx_credits;
  int unsigned send_pct;
  int unsigned burst_max;
  real bytes_per_cycle;
  real budget;
  int unsigned weight;
  int unsigned cells_sent;
  int unsigned packets_sent;
  mzp_packet lost[$];

  // From the block
  int unsigned init_credits;
  int unsigned credit_delay;
  int unsigned credit_pct[int unsigned];
  int unsigned tx_credits[int unsigned];
  int unsigned credit_dst[$];
  longint unsigned credit_due[$];
  rx_stream_t streams[int unsigned];
  int unsigned cells_seen;
  int unsigned ctrl_cells;
  int unsigned errors;
  int unsigned cut_packets;
  // A start at slot 0 of a cell may end the open packet of its stream, as a receiver does after a
  // gap, while uncorrectable errors can lose a parked packet's state
  bit allow_restart;
  int unsigned restarts;
  mzp_xchg_player xchg;
  int unsigned ctrl_sent;
  longint unsigned pace_bytes[int unsigned];
  longint unsigned pace_from;

  bit link_seen;
  longint unsigned cycle;
  longint unsigned link_rise_cycle;
  longint unsigned last_activity;
  longint unsigned first_send;
  longint unsigned last_send;
  longint unsigned sent_bytes;
  int unsigned link_rises;

  function new(virtual mzp_fab_if vif, mzp_fab_sink sink, int unsigned num_ports);
    this.vif = vif;
    this.sink = sink;
    this.num_ports = num_ports;
    own_port = 0;
    rx_credits = 0;
    send_pct = 100;
    burst_max = 4;
    bytes_per_cycle = 0.0;
    budget = 0.0;
    weight = 0;
    init_credits = 16;
    credit_delay = 4;
    for (int d = 0; d < num_ports; d++) credit_pct[d] = 100;
    cells_sent = 0;
    packets_sent = 0;
    cells_seen = 0;
    ctrl_cells = 0;
    errors = 0;
    cut_packets = 0;
    allow_restart = 1'b0;
    restarts = 0;
    xchg = null;
    ctrl_sent = 0;
    pace_from = 0;
    link_seen = 1'b0;
    cycle = 0;
    link_rises = 0;
    last_activity = 0;
    first_send = 0;
    last_send = 0;
    sent_bytes = 0;
  endfunction

  function void error(string text);
    errors++;
    sink.fabric_error(text);
  endfunction

  // Queue a packet from port src in class cls; ih.len is set here
  function void send(int unsigned src, int unsigned cls, mzp_ih_t ih, mzp_packet pkt);
    ih.len = LEN_W'(pkt.size());
    pending[src*8+cls].push_back(pkt);
    pending_ih[src*8+cls].push_back(ih);
  endfunction

  function bit idle();
    int unsigned total;
    total = cells.size();
    foreach (pending[key]) total += pending[key].size();
    return total == 0;
  endfunction

  function bit quiet();
    foreach (streams[key]) if (streams[key].open) return 1'b0;
    return 1'b1;
  endfunction

  // Pack a burst of one stream into cells at 16-byte slots
  function void pack_burst(int unsigned key);
    logic [CELL_DATA_W-1:0] data;
    bit has_sop;
    int unsigned slot;
    int unsigned sop_slot;
    int unsigned at;
    int unsigned count;
    bytes_t bytes;
    logic [127:0] ih_bits;
    mzp_packet pkt;
    mzp_ih_t ih;
    mzp_cell_hdr_t hdr;
    data = '0;
    has_sop = 1'b0;
    slot = 0;
    sop_slot = 0;
    count = $urandom_range(burst_max, 1);
    while (count > 0 && pending[key].size() > 0) begin
      pkt = pending[key].pop_front();
      ih = pending_ih[key].pop_front();
      ih_bits = ih;
      bytes.delete();
      for (int i = 0; i < IH_BYTES; i++) bytes.push_back(ih_bits[8*i+:8]);
      foreach (pkt.data[i]) bytes.push_back(pkt.data[i]);
      if (has_sop || slot == SLOTS_PER_CELL) begin
        close_cell(key, data, has_sop, sop_slot);
        data = '0;
        has_sop = 1'b0;
        slot = 0;
      end
      has_sop  = 1'b1;
      sop_slot = slot;
      weight += pkt.size();
      at = 0;
      while (at < bytes.size()) begin
        if (slot == SLOTS_PER_CELL) begin
          close_cell(key, data, has_sop, sop_slot);
          data = '0;
          has_sop = 1'b0;
          slot = 0;
        end
        for (int i = 0; i < SLOT_BYTES; i++) begin
          if (at + i < bytes.size()) data[8*(slot*SLOT_BYTES+i)+:8] = bytes[at+i];
        end
        at += SLOT_BYTES;
        slot++;
      end
      packets_sent++;
      count--;
    end
    if (slot > 0) close_cell(key, data, has_sop, sop_slot);
  endfunction

  function void close_cell(int unsigned key, logic [CELL_DATA_W-1:0] data, bit has_sop,
                           int unsigned sop_slot);
    mzp_cell_hdr_t hdr;
    cell_t item;
    hdr = '0;
    hdr.ctype = CELL_DATA;
    hdr.dst = PORT_W'(own_port);
    hdr.src = PORT_W'(key / 8);
    hdr.cls = CLASS_W'(key % 8);
    if (!tx_seq.exists(key)) tx_seq[key] = 0;
    hdr.seq = SEQ_W'(tx_seq[key]);
    tx_seq[key] = (tx_seq[key] + 1) % 256;
    hdr.sop = has_sop;
    hdr.sop_slot = 2'(sop_slot);
    item.hdr = hdr;
    item.data = data;
    item.weight = weight;
    weight = 0;
    cells.push_back(item);
    cell_keys.push_back(key);
  endfunction

  // Drop everything in flight toward the block and the block's half-received packets
  function void link_down();
    foreach (pending[key]) begin
      foreach (pending[key][i]) lost.push_back(pending[key][i]);
    end
    pending.delete();
    pending_ih.delete();
    cells.delete();
    cell_keys.delete();
    rx_credits = 0;
    tx_credits.delete();
    credit_dst.delete();
    credit_due.delete();
    foreach (streams[key]) begin
      if (streams[key].open) cut_packets++;
    end
    streams.delete();
  endfunction

  function void link_up();
    tx_seq.delete();
    link_rises++;
    link_rise_cycle = cycle;
    for (int d = 0; d < num_ports; d++) begin
      for (int i = 0; i < init_credits; i++) begin
        credit_dst.push_back(d);
        credit_due.push_back(cycle);
      end
    end
  endfunction

  task run();
    fork
      main_loop();
    join_none
  endtask

  task automatic main_loop();
    bit link;
    bit credit_in;
    bit cell_valid;
    logic [CELL_HDR_W-1:0] hdr;
    logic [CELL_DATA_W-1:0] data;
    drive_idle();
    forever begin
      @(negedge vif.clk);
      link = vif.link_up === 1'b1;
      credit_in = vif.rx_credit === 1'b1;
      cell_valid = vif.tx_valid === 1'b1;
      hdr = vif.tx_hdr;
      data = vif.tx_data;
      @(posedge vif.clk);
      #1;
      cycle++;
      if (link && !link_seen) link_up();
      if (!link && link_seen) link_down();
      link_seen = link;
      if (credit_in) rx_credits++;
      if (cell_valid) receive(hdr, data);
      drive();
    end
  endtask

  function void drive_idle();
    vif.rx_valid <= 1'b0;
    vif.rx_hdr <= '0;
    vif.rx_data <= '0;
    vif.tx_credit_valid <= 1'b0;
    vif.tx_credit_dst <= '0;
  endfunction

  function void drive();
    int unsigned keys [$];
    int unsigned pick;
    bit ctrl_now;
    ctrl_now = 1'b0;
    drive_idle();
    if (xchg != null) xchg.tick(cycle);
    if (!link_seen) return;

    // Refill the item queue from a random stream
    if (cells.size() < 4) begin
      foreach (pending[key]) if (pending[key].size() > 0) keys.push_back(key);
      if (keys.size() > 0) pack_burst(keys[$urandom_range(keys.size()-1, 0)]);
    end
    // Pace by the datagram bytes that start in each cell
    if (bytes_per_cycle > 0.0) begin
      budget += bytes_per_cycle;
      if (budget > 4096.0) budget = 4096.0;
    end
    // Send a due control cell ahead of data
    if (xchg != null && rx_credits > 0) begin
      mzp_cell_hdr_t ctrl_hdr;
      logic [CELL_DATA_W-1:0] ctrl_data;
      if (xchg.next_cell(ctrl_hdr, ctrl_data)) begin
        vif.rx_valid <= 1'b1;
        vif.rx_hdr <= ctrl_hdr;
        vif.rx_data <= ctrl_data;
        rx_credits--;
        ctrl_sent++;
        ctrl_now = 1'b1;
      end
    end
    if (cells.size() > 0 && rx_credits > 0 && !ctrl_now && $urandom_range(
            99, 0
        ) < send_pct && (bytes_per_cycle == 0.0 || budget >= 0.0)) begin
      cell_t item;
      item = cells.pop_front();
      if (bytes_per_cycle > 0.0) budget -= real'(item.weight);
      void'(cell_keys.pop_front());
      vif.rx_valid <= 1'b1;
      vif.rx_hdr   <= item.hdr;
      vif.rx_data  <= item.data;
      rx_credits--;
      cells_sent++;
      last_activity = cycle;
      if (first_send == 0) first_send = cycle;
      last_send = cycle;
      sent_bytes += item.weight;
    end

    // Return one transmit credit whose time has come
    foreach (credit_dst[i]) begin
      if (credit_due[i] <= cycle && $urandom_range(99, 0) < credit_pct[credit_dst[i]]) begin
        vif.tx_credit_valid <= 1'b1;
        vif.tx_credit_dst   <= PORT_W'(credit_dst[i]);
        if (!tx_credits.exists(credit_dst[i])) tx_credits[credit_dst[i]] = 0;
        tx_credits[credit_dst[i]]++;
        credit_dst.delete(i);
        credit_due.delete(i);
        break;
      end
    end
  endfunction

  // Check one item from the block and unpack its packets
  function void receive(logic [CELL_HDR_W-1:0] raw, logic [CELL_DATA_W-1:0] data);
    mzp_cell_hdr_t hdr;
    int unsigned key;
    int unsigned dst;
    int unsigned slot;
    bit started;
    hdr = raw;
    dst = hdr.dst;
    cells_seen++;
    last_activity = cycle;
    if (!tx_credits.exists(dst) || tx_credits[dst] == 0) begin
      error($sformatf("item to port %0d without a credit", dst));
    end else begin
      tx_credits[dst]--;
    end
    credit_dst.push_back(dst);
    credit_due.push_back(cycle + credit_delay);
    if (hdr.rsvd != '0) error($sformatf("item to port %0d with reserved bits set", dst));
    if (hdr.ctype == CELL_CTRL) begin
      ctrl_cells++;
      check_ctrl(hdr, data);
      return;
    end
    if (int'(hdr.src) != own_port) begin
      error($sformatf("item with source %0d, own port is %0d", hdr.src, own_port));
    end
    key = dst * 8 + hdr.cls;
    if (!streams.exists(key)) begin
      rx_stream_t fresh;
      fresh.seq_valid = 1'b0;
      fresh.seq = 0;
      fresh.open = 1'b0;
      fresh.need = 0;
      fresh.bad = 1'b0;
      streams[key] = fresh;
    end
    if (streams[key].seq_valid && int'(hdr.seq) != streams[key].seq) begin
      error($sformatf(
            "stream %0d.%0d: sequence %0d, expected %0d", dst, hdr.cls, hdr.seq, streams[key].seq));
    end else if (!streams[key].seq_valid && hdr.seq != 0) begin
      error($sformatf("stream %0d.%0d: first sequence %0d after link-up", dst, hdr.cls, hdr.seq));
    end
    streams[key].seq_valid = 1'b1;
    streams[key].seq = (int'(hdr.seq) + 1) % 256;

    // Walk the slots
    started = 1'b0;
    for (slot = 0; slot < SLOTS_PER_CELL; slot++) begin
      if (!streams[key].open) begin
        if (hdr.sop && int'(hdr.sop_slot) == slot && !started) begin
          started = 1'b1;
          if (slot != 0 && !streams[key].seq_valid) error("start after a gap not at slot 0");
          streams[key].open = 1'b1;
          streams[key].bytes.delete();
          streams[key].need = 0;
          streams[key].bad  = 1'b0;
        end else begin
          if (data[128*slot+:128] != '0) begin
            error($sformatf("stream %0d.%0d: padding slot %0d not zero", dst, hdr.cls, slot));
          end
          continue;
        end
      end else if (hdr.sop && int'(hdr.sop_slot) == slot) begin
        if (allow_restart && slot == 0) begin
          // Drop the open packet and start the new one here
          started = 1'b1;
          restarts++;
          streams[key].bytes.delete();
          streams[key].need = 0;
          streams[key].bad  = 1'b0;
        end else begin
          error($sformatf("stream %0d.%0d: start at slot %0d inside a packet", dst, hdr.cls, slot));
        end
      end
      take_slot(key, dst, hdr, data[128*slot+:128]);
    end
    if (hdr.sop && !started) begin
      error($sformatf(
            "stream %0d.%0d: start flag at slot %0d not honoured", dst, hdr.cls, hdr.sop_slot));
    end
  endfunction

  // Check the layout of a control cell and hand it to the exchange
  function void check_ctrl(mzp_cell_hdr_t hdr, logic [CELL_DATA_W-1:0] data);
    if (xchg == null) begin
      error($sformatf("control cell to port %0d while the exchange is off", hdr.dst));
      return;
    end
    if (hdr.cls != 0 || hdr.seq != 0 || hdr.sop || hdr.sop_slot != 0 || hdr.err) begin
      error($sformatf("control cell to port %0d with header fields set: 0x%016x", hdr.dst, hdr));
    end
    if (int'(hdr.src) != own_port) begin
      error($sformatf("control cell with source %0d, own port is %0d", hdr.src, own_port));
    end
    if (int'(hdr.dst) == own_port || hdr.dst >= num_ports) begin
      error($sformatf("control cell to port %0d", hdr.dst));
      return;
    end
    if (data[39:38] != '0 || data[63:48] != '0) begin
      error($sformatf("control cell to port %0d with reserved bits set", hdr.dst));
    end
    xchg.take(hdr, data);
  endfunction

  function void take_slot(int unsigned key, int unsigned dst, mzp_cell_hdr_t hdr,
                          logic [127:0] slot_data);
    int unsigned have;
    mzp_ih_t ih;
    logic [127:0] ih_bits;
    mzp_packet pkt;
    if (hdr.err) streams[key].bad = 1'b1;
    have = streams[key].bytes.size();
    for (int i = 0; i < SLOT_BYTES; i++) begin
      if (streams[key].need == 0 || have + i < streams[key].need) begin
        streams[key].bytes.push_back(slot_data[8*i+:8]);
      end else if (slot_data[8*i+:8] != 0) begin
        error($sformatf("stream %0d.%0d: byte after a packet's end not zero", dst, hdr.cls));
        break;
      end
      if (streams[key].need == 0 && streams[key].bytes.size() == IH_BYTES) begin
        for (int b = 0; b < IH_BYTES; b++) ih_bits[8*b+:8] = streams[key].bytes[b];
        ih = ih_bits;
        streams[key].need = IH_BYTES + ih.len;
      end
    end
    if (streams[key].need != 0 && streams[key].bytes.size() >= streams[key].need) begin
      for (int b = 0; b < IH_BYTES; b++) ih_bits[8*b+:8] = streams[key].bytes[b];
      ih  = ih_bits;
      pkt = new();
      for (int b = IH_BYTES; b < streams[key].need; b++) pkt.data.push_back(streams[key].bytes[b]);
      if (int'(ih.cls) != int'(hdr.cls) || int'(ih.out_port) != dst) begin
        error(
            $sformatf(
            "packet in stream %0d.%0d has IH port %0d class %0d", dst, hdr.cls, ih.out_port, ih.cls
            ));
      end
      streams[key].open = 1'b0;
      streams[key].bytes.delete();
      streams[key].need = 0;
      sink.take_cell_packet(dst, ih, pkt, streams[key].bad, cycle);
      if (!pace_bytes.exists(key)) pace_bytes[key] = 0;
      if (cycle >= pace_from) pace_bytes[key] += ih.len + IH_BYTES;
    end
  endfunction
endclass
