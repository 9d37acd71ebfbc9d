// Scheduler models of the top-level tests

// One packet that left on the line
typedef struct {
  longint unsigned cycle;
  int unsigned out_if;
  int unsigned id;
  int unsigned bytes;
} sched_departure_t;

// One packet of the reserved-flow fill, at its GPS finish time
typedef struct {
  real at;
  int unsigned flow;
  int unsigned size;
} sched_fill_t;

// Line monitor that notes every departure, then hands the packet to the scoreboard
class mzp_sched_line_sink extends mzp_pkt_sink;
  mzp_top_sb sb;
  sched_departure_t departures[$];
  int unsigned count_on[int unsigned];
  longint unsigned bytes_on[int unsigned];
  longint unsigned first_on[int unsigned];

  function new(mzp_top_sb sb);
    this.sb = sb;
  endfunction

  virtual function void take(mzp_packet pkt, bit tuser, longint unsigned cycle);
    sched_departure_t departure;
    departure.cycle = cycle;
    departure.out_if = pkt.out_if;
    departure.id = pkt.read_stamp();
    departure.bytes = pkt.size();
    departures.push_back(departure);
    if (!count_on.exists(pkt.out_if)) begin
      count_on[pkt.out_if] = 0;
      bytes_on[pkt.out_if] = 0;
      first_on[pkt.out_if] = cycle;
    end
    count_on[pkt.out_if]++;
    bytes_on[pkt.out_if] += pkt.size();
    sb.observe(DEST_LINE, pkt.out_if, pkt, 1'b0, '0, tuser, cycle);
  endfunction

  // Departures of one interface, in order
  function void of_interface(int unsigned line_if, ref sched_departure_t picked[$]);
    picked.delete();
    foreach (departures[i]) if (departures[i].out_if == line_if) picked.push_back(departures[i]);
  endfunction
endclass

// Table words of the line scheduler
class mzp_sched_words;
  static function logic [63:0] flow_word(int unsigned inv_weight, int unsigned line_if);
    return 64'(inv_weight & 32'hFF_FFFF) | (64'(line_if & 32'hFF) << 24);
  endfunction

  static function logic [63:0] interface_word(int unsigned quantum, int unsigned overhead,
                                              int unsigned shift);
    return 64'(quantum & 32'hFFFF) | (64'(overhead & 32'hFF) << 16) | (64'(shift & 32'h1F) << 24);
  endfunction

  static function logic [63:0] shaper(bit on, logic [31:0] rate, int unsigned burst);
    return 64'(on) | (64'(rate) << 1) | (64'(burst & 32'hFFFF) << 33);
  endfunction

  // Rate field in bytes per cycle with 28 fractional bits, and its exact value back
  static function logic [31:0] rate_field(real bytes_per_cycle);
    longint scaled;
    scaled = longint'(bytes_per_cycle * 268435456.0);
    return 32'(scaled);
  endfunction

  static function real rate_of(logic [31:0] field);
    return real'(longint'(field)) / 268435456.0;
  endfunction
endclass

// Exact SCFQ of one interface whose flows are all queued before it starts and never run dry
// until their last packet, so that every tag is its flow's running sum of L * inv_weight
class mzp_scfq_model;
  longint unsigned inv_weight[int unsigned];
  longint unsigned last_tag[int unsigned];
  longint unsigned tag_of[int unsigned];
  int unsigned bytes_of[int unsigned];
  int unsigned flow_of[int unsigned];
  int unsigned largest;

  function new();
    largest = 0;
  endfunction

  function void add_flow(int unsigned flow, longint unsigned weight);
    inv_weight[flow] = weight;
    last_tag[flow]   = 0;
  endfunction

  function void add_packet(int unsigned id, int unsigned flow, int unsigned bytes);
    last_tag[flow] += longint'(bytes) * inv_weight[flow];
    tag_of[id]   = last_tag[flow];
    bytes_of[id] = bytes;
    flow_of[id]  = flow;
    if (bytes > largest) largest = bytes;
  endfunction

  // B(X): bytes of the packets whose tags are at most x
  function longint unsigned bytes_through(longint unsigned x);
    longint unsigned total;
    total = 0;
    foreach (tag_of[id]) if (tag_of[id] <= x) total += bytes_of[id];
    return total;
  endfunction

  // 1/inv_weight summed over the flows
  function real weight_sum();
    real total;
    total = 0.0;
    foreach (inv_weight[flow]) total += 1.0 / real'(inv_weight[flow]);
    return total;
  endfunction
endclass

// Outstanding-packet window of one processor queue
class mzp_proc_window_model;
  int unsigned window;
  int unsigned outstanding;
  int unsigned queued;
  int unsigned sent;
  int unsigned excess;
  int unsigned credit_sum;
  int unsigned credit_events;

  function new(int unsigned window);
    this.window = window;
    outstanding = 0;
    queued = 0;
    sent = 0;
    excess = 0;
    credit_sum = 0;
    credit_events = 0;
  endfunction

  // Credits beyond the count clear it and are counted as excess
  function void credit(int unsigned count);
    if (count > outstanding) begin
      excess += count - outstanding;
      outstanding = 0;
    end else begin
      outstanding -= count;
    end
    serve();
  endfunction

  function void arrive(int unsigned count);
    queued += count;
    serve();
  endfunction

  function void serve();
    while (queued > 0 && (window == 0 || outstanding < window)) begin
      queued--;
      sent++;
      if (outstanding < 255) outstanding++;
    end
  endfunction
endclass
