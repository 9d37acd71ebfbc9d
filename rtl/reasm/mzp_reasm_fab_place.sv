// Placement of a cell's bytes

module mzp_reasm_fab_place #(
    parameter int unsigned NUM_STG = 3,
    parameter int unsigned NUM_HDR = 9,
    parameter int unsigned POS_W = 15,
    localparam int unsigned SLOT_BITS = mzp_pkg::SLOT_BYTES * 8
) (
    // Open packet and the cell
    input logic [                     1:0]                start_slot,
    input logic [               POS_W-1:0]                plen,
    input logic [                     7:0]                cell_index,
    input logic [               POS_W-1:0]                old_rem,
    input logic                                           old_ends,
    input logic [mzp_pkg::CELL_DATA_W-1:0]                cd,
    input logic [             NUM_STG-1:0][SLOT_BITS-1:0] stg,
    input logic [             NUM_HDR-1:0][SLOT_BITS-1:0] hdr,

    // Packet starting in the cell
    input logic [      1:0] new_slot,
    input logic [POS_W-1:0] new_plen,

    // DRAM beats that the open packet closes
    output logic [                            1:0] beat_a,
    output logic [                            1:0] beat_b,
    output logic                                   want_wr0,
    output logic                                   want_wr1,
    output logic [        mzp_pkg::MEM_DATA_W-1:0] data0,
    output logic [mzp_reasm_pkg::BEAT_BYTES_W-1:0] bytes0,
    output logic [        mzp_pkg::MEM_DATA_W-1:0] data1,
    output logic [mzp_reasm_pkg::BEAT_BYTES_W-1:0] bytes1,

    // Header banks and header bytes
    output logic [             NUM_HDR-1:0][9:0] hdr_cell_slot,
    output logic [ mzp_pkg::IH_BYTES*8-1:0]      old_ih,
    output logic [mzp_pkg::HDR_BYTES*8-1:0]      old_hdr,
    output logic [mzp_pkg::HDR_BYTES*8-1:0]      new_hdr
);

  import mzp_pkg::*;
  import mzp_reasm_pkg::*;

  logic [6:0] stage_bytes;
  logic [7:0] beat_full;
  logic [NUM_HDR-1:0][SLOT_BITS-1:0] old_hdr_now;

  assign beat_a = beat_full[1:0];
  assign old_ih = old_hdr_now[0];
  logic [NUM_HDR-1:0][SLOT_BITS-1:0] new_hdr_now;

  // With a start slot s, DRAM beat m-1 closes in slots 0 to s-1 of cell m
  always_comb begin
    stage_bytes = 7'(CELL_BYTES) - 7'({start_slot, 4'h0});
    if (start_slot == 2'd0) begin
      beat_full = cell_index;
      beat_b = cell_index[1:0];
      want_wr0 = (cell_index != '0);
      want_wr1 = 1'b0;
      data0 = cd;
      bytes0 = old_ends ? 7'(old_rem) : 7'(MEM_STRB_W);
      data1 = cd;
      bytes1 = '0;
    end else begin
      beat_full = cell_index - 8'd1;
      beat_b = cell_index[1:0];
      want_wr0 = (beat_full != '0);
      want_wr1 = old_ends && (old_rem > POS_W'({start_slot, 4'h0}));
      data0 = '0;
      for (int i = 0; i < NUM_STG; i++) begin
        if (2'(i) < 2'(4 - start_slot)) data0[i*SLOT_BITS+:SLOT_BITS] = stg[i];
      end
      for (int i = 0; i < 4; i++) begin
        if (2'(i) < start_slot) begin
          data0[(i+4-32'(start_slot))*SLOT_BITS+:SLOT_BITS] = cd[i*SLOT_BITS+:SLOT_BITS];
        end
      end
      bytes0 = (old_ends && (old_rem < POS_W'({start_slot, 4'h0}))) ?
          stage_bytes + 7'(old_rem) : 7'(MEM_STRB_W);
      data1 = cd >> ({start_slot, 4'h0} * 8);
      bytes1 = 7'(old_rem) - 7'({start_slot, 4'h0});
    end
  end

  // Place each header bank against the slots of this cell
  always_comb begin
    for (int b = 0; b < NUM_HDR; b++) begin
      hdr_cell_slot[b] = 10'(b) + 10'(start_slot) - 10'({cell_index, 2'b00});
    end
  end

  // Header bytes of the open packet with this cell merged in
  always_comb begin
    old_hdr_now = hdr;
    for (int b = 0; b < NUM_HDR; b++) begin
      if (hdr_cell_slot[b] < 10'd4) old_hdr_now[b] = cd[hdr_cell_slot[b][1:0]*SLOT_BITS+:SLOT_BITS];
    end
    for (int i = 0; i < HDR_BYTES; i++) begin
      old_hdr[8*i+:8] = (POS_W'(i + IH_BYTES) < plen) ? old_hdr_now[1+i/16][8*(i%16)+:8] : 8'h00;
    end
  end

  // Header bytes of a packet starting in this cell
  always_comb begin
    new_hdr_now = '0;
    for (int b = 0; b < 4; b++) begin
      if (2'(b) <= 2'(3 - new_slot)) new_hdr_now[b] = cd[(32'(new_slot)+b)*SLOT_BITS+:SLOT_BITS];
    end
    for (int i = 0; i < HDR_BYTES; i++) begin
      new_hdr[8*i+:8] = (POS_W'(i + IH_BYTES) < new_plen) ? new_hdr_now[1+i/16][8*(i%16)+:8] : 8'h00;
    end
  end

endmodule
