// Line scheduler table window

module mzp_linesched_tbl #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    parameter type tbl_req_t = mzp_pkg::mzp_tbl_req_t,
    parameter type tbl_rsp_t = mzp_pkg::mzp_tbl_rsp_t,
    parameter int unsigned RAM_ID = mzp_pkg::RAMID_LINESCHED_BASE,
    localparam int unsigned NUM_IF = CFG.num_if,
    localparam int unsigned NUM_CL = CFG.num_flows + CFG.num_if,
    localparam int unsigned CL_W = $clog2(NUM_CL),
    localparam int unsigned IF_IDX_W = (NUM_IF > 1) ? $clog2(NUM_IF) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  run,
    input  mzp_pkg::mzp_ram_ctl_t ram_ctl,
    output mzp_pkg::mzp_ram_err_t ram_err,
    output logic                  init_done,

    // Table window
    input  logic     tbl_req_valid,
    output logic     tbl_req_ready,
    input  tbl_req_t tbl_req,
    output logic     tbl_rsp_valid,
    output tbl_rsp_t tbl_rsp,
    input  logic     tbl_barrier_req,
    output logic     tbl_barrier_done,

    // The calendar has no command under way
    input logic cal_idle,

    // Interface parameters, read at the start of a turn
    input logic turn_rd,
    input logic [IF_IDX_W-1:0] turn_iface,
    output logic turn_rd_busy,
    output mzp_linesched_pkg::iface_par_t iface_par,
    output logic [NUM_IF-1:0][mzp_linesched_pkg::SHIFT_W-1:0] shift,

    // Flow parameters in the calendar
    output logic            flow_wr_en,
    output logic [CL_W-1:0] flow_addr,
    output logic [    31:0] flow_wr_data,
    output logic            flow_rd_en,
    input  logic            flow_rd_ready,
    input  logic            flow_rd_valid,
    input  logic [    31:0] flow_rd_data,
    input  logic            flow_rd_uncorr,

    // Shaper parameters
    output logic                                          shaper_wr_en,
    output logic                           [IF_IDX_W-1:0] shaper_addr,
    output mzp_linesched_pkg::shaper_par_t                shaper_wr_data,
    output logic                                          shaper_rd_en,
    input  logic                                          shaper_rd_ready,
    input  logic                                          shaper_rd_valid,
    input  mzp_linesched_pkg::shaper_par_t                shaper_rd_data,
    input  logic                                          shaper_rd_uncorr
);

  import mzp_pkg::*;
  import mzp_linesched_pkg::*;

  typedef enum logic [1:0] {
    KIND_FLOW,
    KIND_IFACE,
    KIND_SHAPER
  } tbl_kind_e;

  logic tbl_flow;
  logic tbl_iface;
  logic tbl_shaper;
  logic tbl_go;
  logic tbl_rd_q;
  logic tbl_held_valid;
  tbl_req_t tbl_held;
  logic tbl_port_free;
  logic tbl_done_q;
  tbl_rsp_t tbl_answer;
  logic tbl_bad_q;
  tbl_kind_e tbl_kind_q;
  logic ifpar_rd;
  logic [IF_IDX_W-1:0] ifpar_rd_addr;
  logic ifpar_uncorr;
  iface_par_t ifpar_wdata;
  logic ifpar_wr;
  logic barrier_pending;
  logic unused_rvalid;
  logic unused_corr;

  // Decode the held access
  assign tbl_flow = (tbl_held.table_id == TBL_FLOW) && (32'(tbl_held.addr) < NUM_CL);
  assign tbl_iface = (tbl_held.table_id == TBL_IFACE) && (32'(tbl_held.addr) < NUM_IF);
  assign tbl_shaper = (tbl_held.table_id == TBL_SHAPER) && (32'(tbl_held.addr) < NUM_IF);

  // Take an access into a register before it reaches the RAMs
  assign tbl_req_ready = run && !tbl_held_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_held_valid <= 1'b0;
      tbl_held <= '0;
    end else if (tbl_req_valid && tbl_req_ready) begin
      tbl_held_valid <= 1'b1;
      tbl_held <= tbl_req;
    end else if (tbl_go) begin
      tbl_held_valid <= 1'b0;
    end
  end

  // Carry out the access once its RAM port is free
  always_comb begin
    tbl_port_free = 1'b1;
    if (!tbl_held.we && tbl_flow) tbl_port_free = flow_rd_ready;
    else if (!tbl_held.we && tbl_shaper) tbl_port_free = shaper_rd_ready;
  end
  assign tbl_go = tbl_held_valid && tbl_port_free;

  // Drive the parameter RAMs of the calendar and the shapers
  assign flow_wr_en = tbl_go && tbl_held.we && tbl_flow;
  assign flow_addr = CL_W'(tbl_held.addr);
  assign flow_wr_data = tbl_held.wdata[31:0];
  assign flow_rd_en = tbl_held_valid && !tbl_held.we && tbl_flow;
  assign shaper_wr_en = tbl_go && tbl_held.we && tbl_shaper;
  assign shaper_addr = IF_IDX_W'(tbl_held.addr);
  assign shaper_wr_data = shaper_par_t'(tbl_held.wdata[$bits(shaper_par_t)-1:0]);
  assign shaper_rd_en = tbl_held_valid && !tbl_held.we && tbl_shaper;

  // Interface parameters, where the start of a turn goes before a table read
  assign turn_rd_busy = tbl_held_valid && !tbl_held.we && tbl_iface;
  assign ifpar_wr = tbl_go && tbl_held.we && tbl_iface;
  assign ifpar_rd = turn_rd || (tbl_go && !tbl_held.we && tbl_iface);
  assign ifpar_rd_addr = turn_rd ? turn_iface : IF_IDX_W'(tbl_held.addr);
  always_comb begin
    ifpar_wdata = '0;
    ifpar_wdata.quantum_x = tbl_held.wdata[15:0] ^ QUANTUM_DEFAULT;
    ifpar_wdata.overhead = tbl_held.wdata[23:16];
    ifpar_wdata.shift = tbl_held.wdata[28:24];
    ifpar_wdata.be_quantum = tbl_held.wdata[47:32];
  end

  mzp_ram_tp #(
      .DATA_W($bits(iface_par_t)),
      .DEPTH (NUM_IF),
      .RAM_ID(RAM_ID)
  ) u_ifpar (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (ifpar_wr),
      .wr_addr    (IF_IDX_W'(tbl_held.addr)),
      .wr_data    (ifpar_wdata),
      .rd_en      (ifpar_rd),
      .rd_addr    (ifpar_rd_addr),
      .rvalid     (unused_rvalid),
      .rdata      (iface_par),
      .rerr_corr  (unused_corr),
      .rerr_uncorr(ifpar_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err),
      .init_done  (init_done)
  );

  // Keep the bucket width of every interface beside the calendar
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shift <= '0;
    else if (ifpar_wr) shift[IF_IDX_W'(tbl_held.addr)] <= ifpar_wdata.shift;
  end

  // Register the answer once more, so that no RAM output reaches the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rd_q <= 1'b0;
      tbl_done_q <= 1'b0;
      tbl_bad_q <= 1'b0;
      tbl_kind_q <= KIND_FLOW;
      tbl_rsp_valid <= 1'b0;
      tbl_rsp <= '0;
    end else begin
      tbl_done_q <= tbl_go;
      tbl_rd_q <= tbl_go && !tbl_held.we;
      tbl_bad_q <= tbl_go && !(tbl_flow || tbl_iface || tbl_shaper);
      tbl_kind_q <= tbl_flow ? KIND_FLOW : (tbl_iface ? KIND_IFACE : KIND_SHAPER);
      tbl_rsp_valid <= tbl_done_q;
      tbl_rsp <= tbl_answer;
    end
  end

  always_comb begin
    tbl_answer = '0;
    tbl_answer.err = tbl_bad_q;
    if (tbl_rd_q && !tbl_bad_q) begin
      case (tbl_kind_q)
        KIND_FLOW: begin
          tbl_answer.rdata[31:0] = flow_rd_data;
          tbl_answer.err = flow_rd_uncorr;
        end
        KIND_IFACE: begin
          tbl_answer.rdata[15:0] = iface_par.quantum_x ^ QUANTUM_DEFAULT;
          tbl_answer.rdata[23:16] = iface_par.overhead;
          tbl_answer.rdata[28:24] = iface_par.shift;
          tbl_answer.rdata[47:32] = iface_par.be_quantum;
          tbl_answer.err = ifpar_uncorr;
        end
        default: begin
          tbl_answer.rdata[$bits(shaper_par_t)-1:0] = shaper_rd_data;
          tbl_answer.err = shaper_rd_uncorr;
        end
      endcase
    end
  end

  // Answer a barrier once the calendar command in progress has finished
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_pending  <= 1'b0;
      tbl_barrier_done <= 1'b0;
    end else begin
      tbl_barrier_done <= 1'b0;
      if ((tbl_barrier_req || barrier_pending) && cal_idle) begin
        tbl_barrier_done <= 1'b1;
        barrier_pending  <= 1'b0;
      end else if (tbl_barrier_req) begin
        barrier_pending <= 1'b1;
      end
    end
  end

  logic unused;
  assign unused = ^{unused_rvalid, unused_corr, tbl_held.addr, tbl_held.wdata};

  // Assertions
  a_read_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_rd_q && !tbl_bad_q |-> (tbl_kind_q != KIND_FLOW || flow_rd_valid) &&
      (tbl_kind_q != KIND_SHAPER || shaper_rd_valid));
  a_one_held :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req_ready |-> !tbl_held_valid);
  a_hold_until_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !tbl_req_ready);

endmodule
