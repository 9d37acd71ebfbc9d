// Fabric rate allocator

module mzp_fabsched_alloc #(
    parameter mzp_pkg::mzp_cfg_t CFG = mzp_pkg::MZP_CFG_DEFAULT,
    localparam int unsigned NUM_PORTS = CFG.num_fab_ports,
    localparam int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_VOQ = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned NUM_MUL = (NUM_PORTS > 16) ? 2 : 1,
    localparam int unsigned RATE_W = mzp_fabsched_pkg::FAB_RATE_W,
    localparam int unsigned BACKLOG_W = mzp_fabsched_pkg::FAB_BACKLOG_W,
    localparam int unsigned VOQ_IDX_W = $clog2(NUM_VOQ),
    localparam int unsigned PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                           start,
    input logic [ RATE_W-1:0]             capacity,
    input logic [NUM_VOQ-1:0][RATE_W-1:0] snap_reserved,

    // Snapshot backlogs of one source, FAB_BACKLOG_READ_DELAY cycles after the read
    output logic                                  backlog_rd_en,
    output logic [ PORT_IDX_W-1:0]                backlog_rd_port,
    input  logic [NUM_CLASSES-1:0][BACKLOG_W-1:0] backlog_word,

    // Sources counted at their base, whose snap_reserved is that base and is given as it is
    input logic [NUM_PORTS-1:0] snap_counted,

    output logic [NUM_MUL-1:0]                rate_we,
    output logic [NUM_MUL-1:0][VOQ_IDX_W-1:0] rate_voq,
    output logic [NUM_MUL-1:0][   RATE_W-1:0] rate,
    output logic                              done,
    output logic                              oversub,
    output logic                              busy
);

  localparam int unsigned RSUM_W = RATE_W + VOQ_IDX_W;
  localparam int unsigned BSUM_W = BACKLOG_W + VOQ_IDX_W;
  localparam int unsigned DIV_W = (BSUM_W > RSUM_W) ? BSUM_W : RSUM_W;
  localparam int unsigned MSB_W = $clog2(BSUM_W);

  // Factor width and the extra bits below the backlog's leading one
  localparam int unsigned FACTOR_W = 41;
  localparam int unsigned GUARD = FACTOR_W - RATE_W;
  localparam int unsigned EXACT_MSB = GUARD - 1;
  localparam int unsigned QUOT_BITS = FACTOR_W + 1;
  localparam int unsigned DIV_STEPS = QUOT_BITS / 2;
  localparam int unsigned DIVIDEND_W = RATE_W + BSUM_W + GUARD + 1;
  localparam int unsigned SCALE_W = $clog2(DIVIDEND_W);
  localparam int unsigned STEP_W = $clog2(DIV_STEPS + 1);
  localparam int unsigned OPERAND_W = (BACKLOG_W > RATE_W) ? BACKLOG_W : RATE_W;
  localparam int unsigned SPLIT = (FACTOR_W + 1) / 2;
  localparam int unsigned PROD_W = OPERAND_W + FACTOR_W;
  localparam int unsigned ISSUE_W = $clog2(NUM_VOQ / NUM_MUL + 1);
  localparam int unsigned READ_DELAY = mzp_fabsched_pkg::FAB_BACKLOG_READ_DELAY;
  localparam int unsigned CLASS_W = $clog2(NUM_CLASSES);
  localparam int unsigned PIPE = 4 + READ_DELAY;

  typedef enum logic [2:0] {
    ALLOC_IDLE,
    ALLOC_SUM,
    ALLOC_CAP,
    ALLOC_NORM,
    ALLOC_DIV,
    ALLOC_PASS,
    ALLOC_DRAIN
  } alloc_state_e;

  alloc_state_e state;
  logic [RATE_W-1:0] pass_capacity;
  logic [PORT_IDX_W-1:0] read_port;
  logic read_more;
  logic [READ_DELAY-1:0] sum_valid;
  logic [READ_DELAY-1:0][PORT_IDX_W-1:0] sum_src;
  logic [PORT_IDX_W-1:0] sum_port;
  logic [RSUM_W-1:0] sum_reserved;
  logic [RSUM_W-1:0] sum_fixed;
  logic [BSUM_W-1:0] sum_backlog;
  logic [RSUM_W-1:0] port_reserved;
  logic [BSUM_W-1:0] port_backlog;

  logic [MSB_W-1:0] backlog_msb;
  logic [RATE_W-1:0] excess;
  logic [DIVIDEND_W-1:0] dividend;
  logic [SCALE_W-1:0] scale;
  logic no_share;

  logic [DIV_W:0] remainder;
  logic [DIV_W-1:0] divisor;
  logic [QUOT_BITS-1:0] dividend_low;
  logic [QUOT_BITS-1:0] quotient;
  logic [STEP_W-1:0] div_step;
  logic [DIV_W:0] rem_one;
  logic [DIV_W:0] rem_two;
  logic bit_one;
  logic bit_two;

  logic [FACTOR_W-1:0] factor;
  logic [FACTOR_W-1:0] factor_first;
  logic exact;
  logic [ISSUE_W-1:0] issue;
  logic [2:0] drain;

  // Read the backlog words one source per cycle, and follow each read to its word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= '0;
      sum_src   <= '0;
    end else begin
      sum_valid[0] <= (state == ALLOC_SUM) && read_more;
      sum_src[0]   <= read_port;
      for (int d = 1; d < READ_DELAY; d++) begin
        sum_valid[d] <= sum_valid[d-1];
        sum_src[d]   <= sum_src[d-1];
      end
    end
  end

  assign sum_port = sum_src[READ_DELAY-1];

  // Sum the reservations and backlogs of the source whose word arrives
  always_comb begin
    port_reserved = '0;
    port_backlog  = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      port_reserved += RSUM_W'(snap_reserved[sum_port*NUM_CLASSES+c]);
      port_backlog += BSUM_W'(backlog_word[c]);
    end
  end

  // Find the leading one of the backlog sum
  always_comb begin
    backlog_msb = '0;
    for (int b = 0; b < BSUM_W; b++) begin
      if (sum_backlog[b]) backlog_msb = MSB_W'(b);
    end
  end

  // Choose the case and set up the division
  always_comb begin
    excess = pass_capacity - RATE_W'(sum_reserved);
    if (sum_reserved > RSUM_W'(pass_capacity)) begin
      dividend = DIVIDEND_W'(pass_capacity) << FACTOR_W;
      scale    = SCALE_W'(FACTOR_W);
    end else begin
      dividend = DIVIDEND_W'(excess) << (32'(backlog_msb) + GUARD);
      scale    = SCALE_W'(backlog_msb) + SCALE_W'(GUARD);
    end
  end

  // Two restoring steps per cycle
  always_comb begin
    rem_one = {remainder[DIV_W-1:0], dividend_low[QUOT_BITS-1]};
    bit_one = rem_one >= {1'b0, divisor};
    if (bit_one) rem_one = rem_one - {1'b0, divisor};
    rem_two = {rem_one[DIV_W-1:0], dividend_low[QUOT_BITS-2]};
    bit_two = rem_two >= {1'b0, divisor};
    if (bit_two) rem_two = rem_two - {1'b0, divisor};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ALLOC_IDLE;
      pass_capacity <= '0;
      read_port <= '0;
      read_more <= 1'b0;
      sum_reserved <= '0;
      sum_fixed <= '0;
      sum_backlog <= '0;
      oversub <= 1'b0;
      no_share <= 1'b0;
      exact <= 1'b0;
      remainder <= '0;
      divisor <= '0;
      dividend_low <= '0;
      quotient <= '0;
      div_step <= '0;
      factor <= '0;
      issue <= '0;
      drain <= '0;
    end else begin
      case (state)
        ALLOC_IDLE: begin
          if (start) begin
            state <= ALLOC_SUM;
            pass_capacity <= capacity;
            read_port <= '0;
            read_more <= 1'b1;
            sum_reserved <= '0;
            sum_fixed <= '0;
            sum_backlog <= '0;
          end
        end

        ALLOC_SUM: begin
          if (read_more) begin
            read_port <= read_port + 1'b1;
            if (32'(read_port) == NUM_PORTS - 1) read_more <= 1'b0;
          end
          if (sum_valid[READ_DELAY-1]) begin
            if (snap_counted[sum_port]) sum_fixed <= sum_fixed + port_reserved;
            else sum_reserved <= sum_reserved + port_reserved;
            sum_backlog <= sum_backlog + port_backlog;
            if (32'(sum_port) == NUM_PORTS - 1) state <= ALLOC_CAP;
          end
        end

        // Take the bases of the counted sources out of the capacity
        ALLOC_CAP: begin
          pass_capacity <= (sum_fixed >= RSUM_W'(pass_capacity)) ? '0 :
              pass_capacity - RATE_W'(sum_fixed);
          state <= ALLOC_NORM;
        end

        ALLOC_NORM: begin
          oversub <= sum_reserved > RSUM_W'(pass_capacity);
          no_share <= (sum_reserved <= RSUM_W'(pass_capacity)) && (sum_backlog == '0);
          exact <= (sum_reserved > RSUM_W'(pass_capacity)) || (32'(backlog_msb) < EXACT_MSB);
          divisor <= (sum_reserved > RSUM_W'(pass_capacity)) ? DIV_W'(sum_reserved) : DIV_W'(sum_backlog);
          remainder <= (DIV_W + 1)'(dividend >> QUOT_BITS);
          dividend_low <= dividend[QUOT_BITS-1:0];
          quotient <= '0;
          div_step <= '0;
          state <= ALLOC_DIV;
        end

        ALLOC_DIV: begin
          remainder <= rem_two;
          dividend_low <= dividend_low << 2;
          quotient <= {quotient[QUOT_BITS-3:0], bit_one, bit_two};
          div_step <= div_step + 1'b1;
          if (32'(div_step) == DIV_STEPS - 1) state <= ALLOC_PASS;
        end

        ALLOC_PASS: begin
          if (issue == '0) factor <= factor_first;
          issue <= issue + 1'b1;
          if (32'(issue) == NUM_VOQ / NUM_MUL - 1) begin
            issue <= '0;
            drain <= '0;
            state <= ALLOC_DRAIN;
          end
        end

        ALLOC_DRAIN: begin
          drain <= drain + 1'b1;
          if (32'(drain) == PIPE) state <= ALLOC_IDLE;
        end

        default: state <= ALLOC_IDLE;
      endcase
    end
  end

  assign busy = state != ALLOC_IDLE;
  assign done = (state == ALLOC_DRAIN) && (32'(drain) == PIPE);

  // Product pipeline, one lane per multiplier
  logic issue_valid;
  logic [SCALE_W-1:0] pass_scale;
  logic [VOQ_IDX_W-1:0] issue_voq;

  assign issue_valid = state == ALLOC_PASS;
  assign issue_voq = VOQ_IDX_W'(32'(issue) * NUM_MUL);

  // Read the word of the source of the VOQs issued, which every lane shares
  assign backlog_rd_en = issue_valid || ((state == ALLOC_SUM) && read_more);
  assign backlog_rd_port = issue_valid ? PORT_IDX_W'(issue_voq >> CLASS_W) : read_port;
  // The quotient plus one makes every product the exact floor, because a share below an integer
  // misses it by at least one over the divisor, more than the added unit can cover. With a
  // backlog sum of 2^24 or more that margin is gone, and the quotient is used as it is.
  assign factor_first = no_share ? '0 : quotient[FACTOR_W-1:0] + FACTOR_W'(exact);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_scale <= '0;
    else if (state == ALLOC_NORM) pass_scale <= scale;
  end

  for (genvar l = 0; l < NUM_MUL; l++) begin : g_lane
    logic [READ_DELAY-1:0] read_valid;
    logic [READ_DELAY-1:0][VOQ_IDX_W-1:0] read_voq;
    logic [VOQ_IDX_W-1:0] voq;
    logic counted;
    logic s1_valid;
    logic [VOQ_IDX_W-1:0] s1_voq;
    logic [OPERAND_W-1:0] s1_operand;
    logic [RATE_W-1:0] s1_base;
    logic [FACTOR_W-1:0] s1_factor;
    logic s2_valid;
    logic [VOQ_IDX_W-1:0] s2_voq;
    logic [OPERAND_W+SPLIT-1:0] s2_low;
    logic [PROD_W-SPLIT-1:0] s2_high;
    logic [RATE_W-1:0] s2_base;
    logic s3_valid;
    logic [VOQ_IDX_W-1:0] s3_voq;
    logic [PROD_W-1:0] s3_product;
    logic [RATE_W-1:0] s3_base;
    logic [PROD_W-1:0] shifted;

    // Wait for the backlog word of the issued VOQ. The factor is set in the first issue cycle
    // and holds for the pass.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid <= '0;
        read_voq   <= '0;
      end else begin
        read_valid[0] <= issue_valid;
        read_voq[0]   <= issue_voq + VOQ_IDX_W'(l);
        for (int d = 1; d < READ_DELAY; d++) begin
          read_valid[d] <= read_valid[d-1];
          read_voq[d]   <= read_voq[d-1];
        end
      end
    end

    assign voq = read_voq[READ_DELAY-1];
    assign counted = snap_counted[PORT_IDX_W'(voq >> CLASS_W)];

    // Read the operand: backlog when sharing excess, reservation when scaling down
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s1_valid <= 1'b0;
        s1_voq <= '0;
        s1_operand <= '0;
        s1_base <= '0;
        s1_factor <= '0;
      end else begin
        s1_valid <= read_valid[READ_DELAY-1];
        s1_voq <= voq;
        s1_operand <= counted ? '0 : oversub ? OPERAND_W'(snap_reserved[voq]) :
            OPERAND_W'(backlog_word[voq[CLASS_W-1:0]]);
        s1_base <= (oversub && !counted) ? '0 : snap_reserved[voq];
        s1_factor <= factor;
      end
    end

    // Multiply in two halves
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s2_valid <= 1'b0;
        s2_voq   <= '0;
        s2_low   <= '0;
        s2_high  <= '0;
        s2_base  <= '0;
      end else begin
        s2_valid <= s1_valid;
        s2_voq   <= s1_voq;
        s2_low   <= s1_operand * s1_factor[SPLIT-1:0];
        s2_high  <= s1_operand * s1_factor[FACTOR_W-1:SPLIT];
        s2_base  <= s1_base;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s3_valid <= 1'b0;
        s3_voq <= '0;
        s3_product <= '0;
        s3_base <= '0;
      end else begin
        s3_valid <= s2_valid;
        s3_voq <= s2_voq;
        s3_product <= PROD_W'(s2_low) + (PROD_W'(s2_high) << SPLIT);
        s3_base <= s2_base;
      end
    end

    // Round down and add the reservation
    assign shifted = s3_product >> pass_scale;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rate_we[l] <= 1'b0;
        rate_voq[l] <= '0;
        rate[l] <= '0;
      end else begin
        rate_we[l] <= s3_valid;
        rate_voq[l] <= s3_voq;
        rate[l] <= s3_base + RATE_W'(shifted);
      end
    end

    a_share_fits :
    assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> (shifted >> RATE_W) == '0);
  end

  // Assertions
  logic [RSUM_W-1:0] set_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_sum <= '0;
    end else if (start) begin
      set_sum <= '0;
    end else begin
      set_sum <= set_sum + ((rate_we[0]) ? RSUM_W'(rate[0]) : '0) +
          ((NUM_MUL > 1 && rate_we[NUM_MUL-1]) ? RSUM_W'(rate[NUM_MUL-1]) : '0);
    end
  end

  a_set_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |=> set_sum <= RSUM_W'(pass_capacity) + sum_fixed);
  a_factor_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ALLOC_PASS && !no_share |-> !quotient[QUOT_BITS-1]);
  a_backlog_read_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> (issue_voq >> CLASS_W) == ((issue_voq + VOQ_IDX_W'(NUM_MUL - 1)) >> CLASS_W));
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ALLOC_IDLE);
  if (READ_DELAY < 1) begin : g_delay_check
    $error("the factor register needs a cycle before the first operand");
  end
  a_remainder_below :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ALLOC_DIV |-> remainder < {1'b0, divisor} || divisor == '0);

endmodule
