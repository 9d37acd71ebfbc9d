// Processor beats to line-format beats

module mzp_reasm_pgear (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic [mzp_pkg::TS_W-1:0] now,
    input logic [mzp_pkg::TS_W-1:0] timeout,
    input logic ctx_timed_out,

    input  logic                            proc_rx_tvalid,
    output logic                            proc_rx_tready,
    input  logic [mzp_pkg::PROC_DATA_W-1:0] proc_rx_tdata,
    input  logic [mzp_pkg::PROC_KEEP_W-1:0] proc_rx_tkeep,
    input  logic                            proc_rx_tlast,
    input  logic                            proc_rx_tuser,

    output logic                           out_valid,
    input  logic                           out_ready,
    output mzp_reasm_pkg::mzp_reasm_beat_t out_beat
);

  import mzp_pkg::*;
  import mzp_reasm_pkg::*;

  localparam int unsigned GROUP = LINE_DATA_W / PROC_DATA_W;

  typedef enum logic [1:0] {
    PH_IH0,
    PH_IH1,
    PH_DATA
  } phase_e;

  phase_e phase;
  logic [IH_BYTES*8-1:0] ih;
  logic [LINE_DATA_W-1:0] acc;
  logic [1:0] acc_beats;
  logic [NBYTES_W-1:0] acc_bytes;
  logic acc_abort;
  logic take;
  logic [3:0] beat_bytes;
  logic emit;
  logic mid_packet;
  logic sent;
  logic [TS_W-1:0] last_take;
  logic idle_expired;
  logic ctx_closed;
  logic flush;

  // Restart after a time-out
  // A packet cut before its first line beat left is forgotten here on its own idle time. Once a
  // line beat has left, the context owns the time-out, and the next packet is held back until
  // the context reports it, so that its beats can never join the old packet.
  assign mid_packet = (phase != PH_IH0);
  assign flush = mid_packet && (sent ? ctx_closed : idle_expired);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_take <= '0;
      idle_expired <= 1'b0;
      ctx_closed <= 1'b0;
    end else begin
      if (take) last_take <= now;
      idle_expired <= !take && ((now - last_take) >= timeout);
      if (flush || !mid_packet) ctx_closed <= 1'b0;
      else if (ctx_timed_out && sent) ctx_closed <= 1'b1;
    end
  end

  assign proc_rx_tready = run && (!out_valid || out_ready) &&
      !(mid_packet && (idle_expired || ctx_closed));
  assign take = proc_rx_tvalid && proc_rx_tready;

  // Count the valid bytes of one beat
  always_comb begin
    beat_bytes = '0;
    for (int i = 0; i < PROC_KEEP_W; i++) beat_bytes = beat_bytes + 4'(proc_rx_tkeep[i]);
  end

  // A line beat leaves on every fourth datagram beat and at the packet end
  assign emit = take && (proc_rx_tlast || ((phase == PH_DATA) && (acc_beats == 2'(GROUP - 1))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PH_IH0;
      acc_beats <= '0;
      acc_bytes <= '0;
      acc_abort <= 1'b0;
      out_valid <= 1'b0;
      sent <= 1'b0;
    end else begin
      if (out_valid && out_ready) out_valid <= 1'b0;
      if (flush) begin
        phase <= PH_IH0;
        acc_beats <= '0;
        acc_bytes <= '0;
        acc_abort <= 1'b0;
        sent <= 1'b0;
      end
      if (take) begin
        if (emit) begin
          out_valid <= 1'b1;
          sent <= !proc_rx_tlast;
          acc_beats <= '0;
          acc_bytes <= '0;
          acc_abort <= 1'b0;
        end else if (phase == PH_DATA) begin
          acc_beats <= acc_beats + 1'b1;
          acc_bytes <= acc_bytes + NBYTES_W'(beat_bytes);
          acc_abort <= acc_abort || proc_rx_tuser;
        end else begin
          acc_abort <= acc_abort || proc_rx_tuser;
        end
        if (proc_rx_tlast) begin
          phase <= PH_IH0;
        end else if (phase == PH_IH0) begin
          phase <= PH_IH1;
        end else begin
          phase <= PH_DATA;
        end
      end
    end
  end

  // Collect the IH and the datagram bytes
  always_ff @(posedge clk) begin
    if (take) begin
      if (phase == PH_IH0) ih[PROC_DATA_W-1:0] <= proc_rx_tdata;
      if (phase == PH_IH1) ih[2*PROC_DATA_W-1:PROC_DATA_W] <= proc_rx_tdata;
      if (phase == PH_DATA) acc[acc_beats*PROC_DATA_W+:PROC_DATA_W] <= proc_rx_tdata;
      if (emit) begin
        out_beat.data <= acc;
        out_beat.nbytes <= acc_bytes;
        out_beat.aborted <= acc_abort || proc_rx_tuser;
        out_beat.last <= proc_rx_tlast;
        out_beat.ctx <= '0;
        out_beat.ih <= ih;
        if (phase == PH_DATA) begin
          out_beat.data[acc_beats*PROC_DATA_W+:PROC_DATA_W] <= proc_rx_tdata;
          out_beat.nbytes <= acc_bytes + NBYTES_W'(beat_bytes);
        end
        if (phase == PH_IH0) out_beat.ih[PROC_DATA_W-1:0] <= proc_rx_tdata;
        if (phase == PH_IH1) out_beat.ih[2*PROC_DATA_W-1:PROC_DATA_W] <= proc_rx_tdata;
      end
    end
  end

  // Assertions
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ));
  a_no_take_on_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !take);
  a_ready_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !proc_rx_tready);

endmodule
