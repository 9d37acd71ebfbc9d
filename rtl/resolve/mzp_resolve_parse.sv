// Header parser and flow hash

module mzp_resolve_parse #(
    parameter type hdr_rec_t = mzp_pkg::mzp_hdr_rec_t,
    parameter type rec_t = mzp_resolve_pkg::mzp_resolve_parsed_t,
    parameter int unsigned TAG_BITS = mzp_pkg::TAG_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic     [TAG_BITS-1:0] in_tag,
    input  hdr_rec_t                in_rec,
    output logic                    out_valid,
    output logic     [TAG_BITS-1:0] out_tag,
    output rec_t                    out_rec
);

  import mzp_pkg::*;

  // Extension headers sit at 8-byte positions from byte 40 of the window
  localparam int unsigned NUM_POS = 11;
  localparam int unsigned POS_W = 4;
  localparam logic [POS_W-1:0] POS_NONE = 4'hF;
  localparam int unsigned IPV6_BASE = 40;
  localparam int unsigned STEPS_PER_STAGE = 2;
  localparam int unsigned WALK_STAGES = (NUM_POS + STEPS_PER_STAGE - 1) / STEPS_PER_STAGE;
  localparam logic [31:0] CRC_POLY = 32'h04C1_1DB7;

  localparam logic [7:0] NH_HOP = 8'd0;
  localparam logic [7:0] NH_TCP = 8'd6;
  localparam logic [7:0] NH_UDP = 8'd17;
  localparam logic [7:0] NH_ROUTING = 8'd43;
  localparam logic [7:0] NH_FRAGMENT = 8'd44;
  localparam logic [7:0] NH_DSTOPT = 8'd60;

  typedef logic [NUM_POS-1:0][31:0] words_t;

  // What the walk needs of each position
  typedef struct packed {
    logic [7:0] next;
    logic [POS_W-1:0] next_pos;
    logic cont_opt;
    logic cont_frag;
    logic nonfirst;
  } pos_info_t;

  // Walk state: the header type at pos while running, the final protocol once done
  typedef struct packed {
    logic done;
    logic [POS_W-1:0] pos;
    logic [7:0] proto;
    logic nonfirst;
  } walk_t;

  typedef struct packed {
    logic valid;
    logic [TAG_BITS-1:0] tag;
    rec_t rec;
    logic v6;
    logic [31:0] crc;
    logic [NUM_POS-1:0] port_fit;
    logic [NUM_POS-1:0] head_fit;
    words_t words;
    logic [7:0] proto4;
    logic [31:0] ports4;
    pos_info_t [NUM_POS-1:0] info;
    walk_t walk;
  } stage_t;

  // The parser reads bytes 0 to 123 of the record only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] byte_at(hdr_rec_t rec, int unsigned index);
    return rec.hdr[8*index+:8];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_ext(logic [7:0] nh);
    return (nh == NH_HOP) || (nh == NH_ROUTING) || (nh == NH_FRAGMENT) || (nh == NH_DSTOPT);
  endfunction

  // CRC-32, most significant bit first
  function automatic logic [31:0] crc_bit(logic [31:0] crc, logic data);
    logic feedback;
    feedback = crc[31] ^ data;
    return {crc[30:0], 1'b0} ^ (feedback ? CRC_POLY : 32'h0);
  endfunction

  // Serial CRC over the low width bits, for the constant tables only
  function automatic logic [31:0] crc_serial(logic [31:0] init, logic [255:0] data,
                                             int unsigned width);
    logic [31:0] value;
    value = init;
    for (int i = int'(width) - 1; i >= 0; i--) value = crc_bit(value, data[i]);
    return value;
  endfunction

  // Columns of the CRC matrix: which remainder bits each message bit flips
  function automatic logic [31:0][255:0] data_masks(int unsigned width);
    logic [31:0][255:0] masks;
    logic [31:0] column;
    masks = '0;
    for (int unsigned i = 0; i < width; i++) begin
      column = crc_serial(32'h0, 256'(1) << i, width);
      for (int unsigned b = 0; b < 32; b++) masks[b][i] = column[b];
    end
    return masks;
  endfunction

  function automatic logic [31:0][31:0] state_masks(int unsigned width);
    logic [31:0][31:0] masks;
    logic [31:0] column;
    masks = '0;
    for (int unsigned j = 0; j < 32; j++) begin
      column = crc_serial(32'(1) << j, '0, width);
      for (int unsigned b = 0; b < 32; b++) masks[b][j] = column[b];
    end
    return masks;
  endfunction

  localparam logic [31:0][255:0] ADDR4_MASKS = data_masks(64);
  localparam logic [31:0][255:0] ADDR6_MASKS = data_masks(256);
  localparam logic [31:0][255:0] TAIL_MASKS = data_masks(40);
  localparam logic [31:0][31:0] TAIL_STATE_MASKS = state_masks(40);
  localparam logic [31:0] ADDR4_BASE = crc_serial(32'hFFFF_FFFF, '0, 64);
  localparam logic [31:0] ADDR6_BASE = crc_serial(32'hFFFF_FFFF, '0, 256);

  // Apply the matrix as one XOR tree per remainder bit
  function automatic logic [31:0] crc_matrix(logic [255:0] data, logic [31:0][255:0] masks,
                                             logic [31:0] base);
    logic [31:0] value;
    for (int unsigned b = 0; b < 32; b++) value[b] = base[b] ^ (^(data & masks[b]));
    return value;
  endfunction

  function automatic logic [31:0] crc_tail(logic [31:0] state, logic [39:0] data);
    logic [31:0] value;
    for (int unsigned b = 0; b < 32; b++) begin
      value[b] = (^(state & TAIL_STATE_MASKS[b])) ^ (^(256'(data) & TAIL_MASKS[b]));
    end
    return value;
  endfunction

  // Advance the walk by one extension header
  function automatic walk_t walk_step(walk_t state, pos_info_t [NUM_POS-1:0] info);
    walk_t next_state;
    pos_info_t here;
    logic frag;
    next_state = state;
    here = '0;
    for (int unsigned j = 0; j < NUM_POS; j++) begin
      if (state.pos == POS_W'(j)) here = info[j];
    end
    if (!state.done && (state.pos < POS_W'(NUM_POS))) begin
      frag = (state.proto == NH_FRAGMENT);
      next_state.proto = here.next;
      if (frag && here.nonfirst) begin
        next_state.done = 1'b1;
        next_state.pos = POS_NONE;
        next_state.nonfirst = 1'b1;
      end else if (frag) begin
        next_state.done = !here.cont_frag;
        next_state.pos  = (state.pos == POS_W'(NUM_POS - 1)) ? POS_NONE : state.pos + 1'b1;
      end else begin
        next_state.done = !here.cont_opt;
        next_state.pos  = here.next_pos;
      end
    end
    return next_state;
  endfunction

  stage_t p0;
  stage_t p1;
  stage_t walk_q[WALK_STAGES];
  logic fin_valid;
  logic [TAG_BITS-1:0] fin_tag;
  rec_t fin_rec;
  logic [31:0] fin_crc;
  logic [7:0] fin_proto;
  logic [31:0] fin_ports;

  // Capture the keys of an accepted record
  logic [7:0] limit_in;
  logic [7:0] byte0;
  logic [3:0] ihl;
  logic [31:0] ports4_in;
  logic ports4_fit;
  logic nonfirst4;
  stage_t p0_next;

  assign byte0 = byte_at(in_rec, 0);
  assign ihl = byte0[3:0];
  assign limit_in = (in_rec.ih.len > LEN_W'(HDR_BYTES)) ? 8'(HDR_BYTES) : in_rec.ih.len[7:0];
  assign nonfirst4 = ({byte_at(in_rec, 6) [4:0], byte_at(in_rec, 7)} != 13'd0);
  assign ports4_fit = (LEN_W'({ihl, 2'b00}) + LEN_W'(4)) <= in_rec.ih.len;

  // Pick the IPv4 ports at the IHL offset
  always_comb begin
    ports4_in = '0;
    for (int unsigned i = 0; i < 16; i++) begin
      if (ihl == 4'(i)) begin
        ports4_in = {
          byte_at(in_rec, 4 * i),
          byte_at(in_rec, 4 * i + 1),
          byte_at(in_rec, 4 * i + 2),
          byte_at(in_rec, 4 * i + 3)
        };
      end
    end
  end

  always_comb begin
    p0_next = '0;
    p0_next.valid = in_valid;
    p0_next.tag = in_tag;
    p0_next.v6 = (byte0[7:4] == 4'd6);

    p0_next.rec.head = in_rec.head;
    p0_next.rec.nchunks = in_rec.nchunks;
    p0_next.rec.len = in_rec.ih.len;
    p0_next.rec.src = in_rec.ih.src;
    p0_next.rec.cmd = in_rec.ih.cmd;
    p0_next.rec.out_port = in_rec.ih.out_port;
    p0_next.rec.out_if = in_rec.ih.out_if;
    p0_next.rec.cls = in_rec.ih.cls;
    p0_next.rec.qid = '{kind: mzp_qkind_e'(in_rec.ih.qkind), index: in_rec.ih.qindex};
    p0_next.rec.credit_count = in_rec.ih.credit_count;
    p0_next.rec.credit_queue = in_rec.ih.credit_queue;
    p0_next.rec.dscp = p0_next.v6 ? {byte0[3:0], in_rec.hdr[15:14]} : in_rec.hdr[15:10];

    for (int unsigned i = 0; i < NUM_POS; i++) begin
      p0_next.words[i] = {
        byte_at(in_rec, IPV6_BASE + 8 * i),
        byte_at(in_rec, IPV6_BASE + 8 * i + 1),
        byte_at(in_rec, IPV6_BASE + 8 * i + 2),
        byte_at(in_rec, IPV6_BASE + 8 * i + 3)
      };
      p0_next.port_fit[i] = (8'(IPV6_BASE + 8 * i + 4) <= limit_in);
      p0_next.head_fit[i] = (8'(IPV6_BASE + 8 * i + 8) <= limit_in);
    end

    p0_next.proto4 = byte_at(in_rec, 9);
    p0_next.ports4 = (ports4_fit && !nonfirst4 &&
        ((p0_next.proto4 == NH_TCP) || (p0_next.proto4 == NH_UDP))) ? ports4_in : '0;
    p0_next.walk.proto = byte_at(in_rec, 6);
    p0_next.walk.done = !(is_ext(byte_at(in_rec, 6)) && p0_next.head_fit[0]);
  end

  // Address bytes 8 to 39, which hold both address pairs
  logic [255:0] addr_in;
  logic [255:0] addr_q;

  always_comb begin
    for (int unsigned i = 0; i < 32; i++) begin
      addr_in[255-8*i-:8] = byte_at(in_rec, 8 + i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0 <= '0;
      addr_q <= '0;
    end else begin
      p0 <= p0_next;
      if (in_valid) addr_q <= addr_in;

      // Carry the addresses and input fields with the record
      p0.rec.key.v6 <= p0_next.v6;
      p0.rec.key.src_addr <= p0_next.v6 ? addr_in[255:128] : {addr_in[223:192], 96'h0};
      p0.rec.key.dst_addr <= p0_next.v6 ? addr_in[127:0] : {addr_in[191:160], 96'h0};
      p0.rec.in_if <= in_rec.ih.in_if;
      p0.rec.in_port <= in_rec.ih.in_port;
    end
  end

  // Hash the addresses and tabulate each extension header position
  stage_t p1_next;
  logic [8:0] opt_end[NUM_POS];
  logic [(1<<POS_W)-1:0] head_fit_all;

  assign head_fit_all = (1 << POS_W)'(p0.head_fit);

  always_comb begin
    p1_next = p0;
    p1_next.crc = p0.v6 ? crc_matrix(addr_q, ADDR6_MASKS, ADDR6_BASE) :
        crc_matrix(256'(addr_q[223:160]), ADDR4_MASKS, ADDR4_BASE);
    for (int unsigned i = 0; i < NUM_POS; i++) begin
      opt_end[i] = 9'(i) + 9'(p0.words[i][23:16]) + 9'd1;
      p1_next.info[i].next = p0.words[i][31:24];
      p1_next.info[i].nonfirst = (p0.words[i][15:3] != 13'd0);
      p1_next.info[i].next_pos = (opt_end[i] < 9'(NUM_POS)) ? POS_W'(opt_end[i]) : POS_NONE;
      p1_next.info[i].cont_opt = is_ext(p0.words[i][31:24]) && (opt_end[i] < 9'(NUM_POS)) &&
          head_fit_all[opt_end[i][POS_W-1:0]];
      if (i + 1 < NUM_POS) begin
        p1_next.info[i].cont_frag = is_ext(p0.words[i][31:24]) && p0.head_fit[i+1];
      end else begin
        p1_next.info[i].cont_frag = 1'b0;
      end
    end
    p1_next.walk.pos = '0;
    p1_next.walk.nonfirst = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1 <= '0;
    end else begin
      p1 <= p1_next;
    end
  end

  // Follow the extension header chain, two headers per stage
  for (genvar s = 0; s < WALK_STAGES; s++) begin : g_walk
    stage_t walk_in;
    stage_t walk_next;

    if (s == 0) begin : g_first
      assign walk_in = p1;
    end else begin : g_next
      assign walk_in = walk_q[s-1];
    end

    always_comb begin
      walk_next = walk_in;
      for (int unsigned k = 0; k < STEPS_PER_STAGE; k++) begin
        walk_next.walk = walk_step(walk_next.walk, walk_in.info);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_q[s] <= '0;
      end else begin
        walk_q[s] <= walk_next;
      end
    end
  end

  // Pick the upper-layer ports, after which the walk tables are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0] proto6;
  logic [31:0] ports6;

  assign last   = walk_q[WALK_STAGES-1];
  assign proto6 = last.walk.proto;

  always_comb begin
    ports6 = '0;
    for (int unsigned j = 0; j < NUM_POS; j++) begin
      if ((last.walk.pos == POS_W'(j)) && last.port_fit[j] && !last.walk.nonfirst &&
          ((proto6 == NH_TCP) || (proto6 == NH_UDP))) begin
        ports6 = last.words[j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid <= 1'b0;
      fin_tag   <= '0;
      fin_rec   <= '0;
      fin_crc   <= '0;
      fin_proto <= '0;
      fin_ports <= '0;
    end else begin
      fin_valid <= last.valid;
      fin_tag   <= last.tag;
      fin_rec   <= last.rec;
      fin_crc   <= last.crc;
      fin_proto <= last.v6 ? proto6 : last.proto4;
      fin_ports <= last.v6 ? ports6 : last.ports4;
    end
  end

  // Finish the hash over protocol and ports
  logic [31:0] crc_final;

  assign crc_final = crc_tail(fin_crc, {fin_proto, fin_ports});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_tag   <= '0;
      out_rec   <= '0;
    end else begin
      out_valid <= fin_valid;
      out_tag <= fin_tag;
      out_rec <= fin_rec;
      out_rec.flow_hash <= crc_final[HASH_W-1:0];
      out_rec.crc <= crc_final;
      out_rec.key.proto <= fin_proto;
      out_rec.key.src_l4 <= fin_ports[31:16];
      out_rec.key.dst_l4 <= fin_ports[15:0];
    end
  end

  // Assertions
  a_walk_done :
  assert property (@(posedge clk) disable iff (!rst_n) last.valid && last.v6 |-> last.walk.done);
  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));

endmodule
