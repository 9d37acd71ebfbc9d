// Filter table window

module mzp_gfilter_window #(
    parameter int unsigned NUM_RULES = 256,
    parameter int unsigned DATA_W = 256,
    parameter type tbl_req_t = mzp_pkg::mzp_tbl_req_t,
    parameter type tbl_rsp_t = mzp_pkg::mzp_tbl_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input  logic     tbl_req_valid,
    output logic     tbl_req_ready,
    input  tbl_req_t tbl_req,
    output logic     tbl_rsp_valid,
    output tbl_rsp_t tbl_rsp,

    // Arbitration with the lookups
    input  logic lookup_waiting,
    input  logic target_busy,
    output logic force_slot,
    output logic grant,
    input  logic active_bank,

    // Access held for its memory
    output mzp_gfilter_pkg::win_target_t                                   target,
    output logic                         [mzp_gfilter_pkg::MEM_WORD_W-1:0] word,
    output logic                                                           we,
    output logic                         [                     DATA_W-1:0] wdata,

    // Window read data, from whichever memory was read
    input logic              rd_valid,
    input logic [DATA_W-1:0] rd_data,
    input logic              rd_uncorr
);

  import mzp_pkg::*;
  import mzp_gfilter_pkg::*;

  localparam int unsigned NUM_BOUNDS = 2 * NUM_RULES;
  localparam int unsigned MAP_ROWS = NUM_BOUNDS + 1;
  localparam int unsigned LOG = log2_of(NUM_BOUNDS);
  localparam int unsigned WAIT_LIMIT = 7;

  typedef struct packed {
    logic valid;
    logic granted;
    logic forced;
    logic [2:0] wait_count;
    logic we;
    win_target_t target;
    logic [MEM_WORD_W-1:0] word;
    logic [DATA_W-1:0] wdata;
  } window_t;

  window_t window_q;
  window_t window_in;
  logic [TBL_ID_W-1:0] offset;
  logic in_range;
  logic [LOG:0] position;
  int unsigned zeros;
  logic read_answer;
  logic answer;

  assign offset = tbl_req.table_id - TBL_GFILTER_BASE;
  assign in_range = (tbl_req.table_id >= TBL_GFILTER_BASE) &&
      (tbl_req.table_id <= TBL_GFILTER_SWAP);
  assign position = (LOG + 1)'(tbl_req.addr) + 1'b1;

  // Find the level of a boundary from the trailing zeros of its position
  always_comb begin
    zeros = LOG;
    for (int b = LOG - 1; b >= 0; b--) begin
      if (position[b]) zeros = b;
    end
  end

  // Decode a window access into its memory and word
  always_comb begin
    window_in = '0;
    window_in.valid = 1'b1;
    window_in.we = tbl_req.we;
    window_in.wdata = tbl_req.wdata[DATA_W-1:0];
    window_in.target.kind = WIN_NONE;
    if (in_range) begin
      if (32'(offset) < 2 * NUM_RANGE_FIELDS) begin
        window_in.target.field = 3'(offset >> 1);
        if (offset[0] == 1'(TBL_OFS_MAP) && 32'(tbl_req.addr) < MAP_ROWS) begin
          window_in.target.kind = WIN_MEM;
          window_in.target.mem = MEM_NUM_W'(MEM_MAP);
          window_in.word = MEM_WORD_W'(tbl_req.addr);
        end else if (offset[0] == 1'(TBL_OFS_BOUNDS) && 32'(tbl_req.addr) < NUM_BOUNDS) begin
          window_in.target.kind = WIN_MEM;
          if (32'(position) == NUM_BOUNDS) begin
            window_in.target.mem = MEM_NUM_W'(MEM_LEVEL0);
          end else begin
            window_in.target.mem = MEM_NUM_W'(MEM_LEVEL0 + LOG - zeros);
            window_in.word = MEM_WORD_W'(position >> (zeros + 1));
          end
        end
      end else if (32'(offset) == TBL_OFS_PROTO && 32'(tbl_req.addr) < PROTO_ROWS) begin
        window_in.target = '{kind: WIN_MEM, field: 3'(FIELD_DIRECT), mem: MEM_NUM_W'(MEM_PROTO)};
        window_in.word   = MEM_WORD_W'(tbl_req.addr);
      end else if (32'(offset) == TBL_OFS_INPUT && 32'(tbl_req.addr) < INPUT_ROWS) begin
        window_in.target = '{kind: WIN_MEM, field: 3'(FIELD_DIRECT), mem: MEM_NUM_W'(MEM_INPUT)};
        window_in.word   = MEM_WORD_W'(tbl_req.addr);
      end else if (32'(offset) == TBL_OFS_ACTION && 32'(tbl_req.addr) < NUM_RULES) begin
        window_in.target = '{
            kind: WIN_MEM,
            field: 3'(FIELD_ACTION),
            mem: MEM_NUM_W'(MEM_ACTION_EXCL)
        };
        window_in.word = MEM_WORD_W'(tbl_req.addr);
      end else if (32'(offset) == TBL_OFS_MASK && tbl_req.addr == '0) begin
        window_in.target = '{kind: WIN_MEM, field: 3'(FIELD_ACTION), mem: MEM_NUM_W'(MEM_MASK)};
      end else if (32'(offset) == TBL_OFS_SWAP) begin
        window_in.target.kind = WIN_SWAP;
      end
    end
  end

  assign tbl_req_ready = init_done && !window_q.valid;

  // Carry out the access in a cycle in which its memory serves no lookup. After seven cycles
  // of waiting, leave one lookup slot empty, which reaches the memory as an idle cycle. A swap
  // takes an input cycle without a lookup.
  assign force_slot = window_q.valid && !window_q.granted && !window_q.forced &&
      (window_q.wait_count == 3'(WAIT_LIMIT));

  always_comb begin
    grant = 1'b0;
    if (window_q.valid && !window_q.granted) begin
      case (window_q.target.kind)
        WIN_MEM:  grant = !target_busy;
        WIN_SWAP: grant = force_slot || !lookup_waiting;
        default:  grant = 1'b1;
      endcase
    end
  end

  assign read_answer = rd_valid && window_q.valid && window_q.granted;
  assign answer = (grant && (window_q.we || window_q.target.kind != WIN_MEM)) || read_answer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else if (tbl_req_valid && tbl_req_ready) begin
      window_q <= window_in;
    end else if (answer) begin
      window_q.valid <= 1'b0;
    end else if (grant) begin
      window_q.granted <= 1'b1;
    end else if (window_q.valid && !window_q.granted) begin
      if (force_slot) window_q.forced <= 1'b1;
      if (!window_q.forced) window_q.wait_count <= window_q.wait_count + 1'b1;
    end
  end

  assign target = window_q.target;
  assign word = window_q.word;
  assign we = window_q.we;
  assign wdata = window_q.wdata;

  // Answer a write in the next cycle, and a read once its word is back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp       <= '0;
    end else begin
      tbl_rsp_valid <= answer;
      tbl_rsp       <= '0;
      if (read_answer) begin
        tbl_rsp.err   <= rd_uncorr;
        tbl_rsp.rdata <= TBL_DATA_W'(rd_data);
      end else if (answer) begin
        tbl_rsp.err <= (window_q.target.kind == WIN_NONE);
        if (!window_q.we && window_q.target.kind == WIN_SWAP) begin
          tbl_rsp.rdata <= TBL_DATA_W'(active_bank);
        end
      end
    end
  end

  // Assertions
  a_grant_once :
  assert property (@(posedge clk) disable iff (!rst_n) grant |=> !grant);
  a_read_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> window_q.granted);
  a_grant_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_q.valid && !window_q.granted |-> ##[0:8+mzp_gfilter_pkg::action_start(
      NUM_BOUNDS
  )] grant);
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_req_valid && !tbl_req_ready |=> tbl_req_valid && $stable(
      tbl_req
  ));

endmodule
