// Line scheduler calendar placement and search

module mzp_linesched_cal_find (
    // Calendar state of the interface
    input logic [mzp_linesched_pkg::BNUM_W-1:0] cursor,
    input logic [mzp_linesched_pkg::LEVELS-1:0][mzp_linesched_pkg::BUCKETS-1:0] occ,
    input logic [mzp_linesched_pkg::BNUM_W-mzp_linesched_pkg::DIGIT_W-1:0] next_span,
    input logic [mzp_linesched_pkg::BUCKETS-1:0] occ_next,

    // Bucket number to be placed, and where it goes
    input logic [mzp_linesched_pkg::BNUM_W-1:0] place_bnum,
    output mzp_linesched_pkg::cal_slot_t place_slot,
    output logic [mzp_linesched_pkg::BNUM_W-mzp_linesched_pkg::DIGIT_W-1:0] place_span,
    output logic place_claim,
    output logic place_busy,

    // First occupied bucket of each level, and whether the next span is served next
    output logic [mzp_linesched_pkg::DIGIT_W-1:0] first0,
    output logic [mzp_linesched_pkg::DIGIT_W-1:0] first1,
    output logic [mzp_linesched_pkg::DIGIT_W-1:0] first2,
    output logic [mzp_linesched_pkg::DIGIT_W-1:0] first_next,
    output logic                                  switch_ok,
    output logic                                  open_joins_next
);

  import mzp_linesched_pkg::*;

  localparam int unsigned SPAN_W = BNUM_W - DIGIT_W;
  localparam logic [1:0] LEVEL_NEXT = 2'd3;

  logic [DIGIT_W-1:0] first2_rot;
  logic [DIGIT_W-1:0] top_start;
  logic [BUCKETS-1:0] occ2_rot;
  logic next_used;

  // Find the first bucket of each level
  always_comb begin
    top_start = cursor[BNUM_W-1:2*DIGIT_W] + 1'b1;
    occ2_rot = (occ[2] >> top_start) | (occ[2] << (DIGIT_W'(BUCKETS - 1) - top_start + 1'b1));
    first0 = first_bucket(occ[0]);
    first1 = first_bucket(occ[1]);
    first2_rot = first_bucket(occ2_rot);
    first2 = first2_rot + top_start;
    first_next = first_bucket(occ_next);
  end

  // Place the bucket number under the cursor
  always_comb begin
    place_slot = cal_place(place_bnum, cursor);
    place_span = (place_slot.level == 2'd0) ? cursor[BNUM_W-1:DIGIT_W] :
        place_bnum[BNUM_W-1:DIGIT_W];
    place_claim = 1'b0;

    // Send a tag of the next span straight to its bank, and claim a free bank for the earliest
    // span ahead, so that its clients need no moves
    if (place_slot.level != 2'd0) begin
      if (next_used) begin
        if (place_span == next_span) begin
          place_slot.level  = LEVEL_NEXT;
          place_slot.bucket = place_bnum[DIGIT_W-1:0];
        end
      end else if ((place_slot.level == 2'd1 && (occ[1] == '0 || first1 > place_slot.bucket)) ||
                   (place_slot.level == 2'd2 && occ[1] == '0 && !occ[2][place_slot.bucket] &&
                    (occ[2] == '0 || place_slot.bucket - top_start < first2_rot))) begin
        place_claim = 1'b1;
        place_slot.level = LEVEL_NEXT;
        place_slot.bucket = place_bnum[DIGIT_W-1:0];
      end
    end

    case (place_slot.level)
      2'd0: place_busy = occ[0][place_slot.bucket];
      2'd1: place_busy = occ[1][place_slot.bucket];
      2'd2: place_busy = occ[2][place_slot.bucket];
      default: place_busy = occ_next[place_slot.bucket];
    endcase
  end

  // Serve the next span's bank once level 0 runs dry, unless a client of levels 1 or 2 lies ahead
  // of that span. A level 2 bucket of the span's own upper digit has to be moved first.
  assign next_used = (occ_next != '0);
  always_comb begin
    if (next_span[SPAN_W-1:DIGIT_W] == cursor[BNUM_W-1:2*DIGIT_W]) begin
      switch_ok = (occ[1] == '0) || (first1 > next_span[DIGIT_W-1:0]);
    end else begin
      switch_ok = (occ[1] == '0) && !occ[2][next_span[SPAN_W-1:DIGIT_W]] &&
          ((occ[2] == '0) || (next_span[SPAN_W-1:DIGIT_W] - top_start < first2_rot));
    end
    switch_ok = switch_ok && next_used;
  end

  // Opening the level 2 bucket whose first span is the next span's also takes over that bank
  assign open_joins_next = next_used && (occ[1] == '0) && (next_span == {first2, DIGIT_W'(0)});

  // Assertions
  always_comb begin
    a_claim_free : assert (!(place_claim && next_used));
  end

endmodule
