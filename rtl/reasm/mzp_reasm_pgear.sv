// Processor beats to line-format beats

module mzp_reasm_pgear (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic [mzp_pkg::TS_W-1:0] now,

    // Activity for the time-out scan, and its verdict
    output mzp_reasm_pkg::mzp_reasm_shadow_t                     shadow,
    input  logic                                                 tmo,
    input  logic                             [mzp_pkg::TS_W-1:0] tmo_seen,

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
  logic [TS_W-1:0] last_take;
  logic cut_pending;
  logic cut;
  logic load;
  logic load_emit;

  // Cut a stalled packet
  // The scan judged the packet from a copy of its last take a few cycles old. A beat taken since
  // then makes the verdict stale, so it is ignored. Once cut, the gathered bytes leave as a last
  // beat marked cut, which the context drops and counts as a time-out whether or not the packet
  // had reached it, and the next beat starts a new IH.
  assign mid_packet = (phase != PH_IH0);
  assign cut = cut_pending && (!out_valid || out_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_take   <= '0;
      cut_pending <= 1'b0;
    end else begin
      if (take) last_take <= now;
      if (cut) cut_pending <= 1'b0;
      else if (tmo && mid_packet && !take && (tmo_seen == last_take)) cut_pending <= 1'b1;
    end
  end

  assign shadow = '{active: mid_packet, last_seen: last_take};

  // Load the data registers without waiting for run, which arrives late from its port
  assign load = proc_rx_tvalid && (!out_valid || out_ready) && !cut_pending;
  assign proc_rx_tready = run && (!out_valid || out_ready) && !cut_pending;
  assign take = load && run;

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
    end else begin
      if (out_valid && out_ready) out_valid <= 1'b0;
      if (cut) begin
        out_valid <= 1'b1;
        phase <= PH_IH0;
        acc_beats <= '0;
        acc_bytes <= '0;
        acc_abort <= 1'b0;
      end
      if (take) begin
        if (emit) begin
          out_valid <= 1'b1;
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

  assign load_emit = load && (proc_rx_tlast ||
      ((phase == PH_DATA) && (acc_beats == 2'(GROUP - 1))));

  // Collect the IH and the datagram bytes
  always_ff @(posedge clk) begin
    if (cut) begin
      out_beat.data <= acc;
      out_beat.nbytes <= acc_bytes;
      out_beat.aborted <= acc_abort;
      out_beat.cut <= 1'b1;
      out_beat.last <= 1'b1;
      out_beat.ctx <= '0;
      out_beat.ih <= ih;
    end
    if (load) begin
      if (phase == PH_IH0) ih[PROC_DATA_W-1:0] <= proc_rx_tdata;
      if (phase == PH_IH1) ih[2*PROC_DATA_W-1:PROC_DATA_W] <= proc_rx_tdata;
      if (phase == PH_DATA) acc[acc_beats*PROC_DATA_W+:PROC_DATA_W] <= proc_rx_tdata;
      if (load_emit) begin
        out_beat.data <= acc;
        out_beat.nbytes <= acc_bytes;
        out_beat.aborted <= acc_abort || proc_rx_tuser;
        out_beat.last <= proc_rx_tlast;
        out_beat.cut <= 1'b0;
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
  a_no_take_on_cut :
  assert property (@(posedge clk) disable iff (!rst_n) cut_pending |-> !take);
  a_cut_mid_packet :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> mid_packet);
  a_ready_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !proc_rx_tready);

endmodule
