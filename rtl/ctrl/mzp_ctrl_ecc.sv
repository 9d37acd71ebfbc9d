// ECC error collector

module mzp_ctrl_ecc #(
    parameter type csr_req_t = mzp_pkg::mzp_csr_req_t,
    parameter type ram_err_t = mzp_pkg::mzp_ram_err_t,
    parameter int unsigned NUM_RAMS = mzp_pkg::NUM_RAM_IDS
) (
    input logic clk,
    input logic rst_n,

    // Register access of this cycle, valid when it is for the block
    input  csr_req_t                           csr_req,
    output logic                               csr_hit,
    output logic     [mzp_pkg::CSR_DATA_W-1:0] csr_rdata,

    // Error events, indexed by RAM identifier
    input  ram_err_t [NUM_RAMS-1:0] ram_err,
    output logic                    corr_evt,
    output logic                    uncorr_evt
);

  import mzp_pkg::*;

  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned ERR_ADDR_W = RAM_ERR_ADDR_W;
  localparam int unsigned RAM_W = $clog2(NUM_RAMS);
  localparam int unsigned LEVELS = RAM_W;
  localparam int unsigned SLOTS = 1 << LEVELS;

  // Pick tree levels before and after its register stage
  localparam int unsigned GROUP_LEVELS = (LEVELS + 1) / 2;
  localparam int unsigned GROUPS = SLOTS >> GROUP_LEVELS;
  localparam int unsigned TOP_LEVELS = LEVELS - GROUP_LEVELS;

  // Register offsets
  localparam logic [OFFSET_W-1:0] REG_ECC_FIRST = 12'h050;
  localparam logic [OFFSET_W-1:0] REG_ECC_CLEAR = 12'h054;
  localparam logic [OFFSET_W-1:0] REG_ECC_COUNT = 12'h200;
  localparam logic [OFFSET_W-1:0] REG_ECC_COUNT_END = 12'h200 + 12'(NUM_RAMS * 4);

  // Field positions
  localparam int unsigned FIRST_VALID_BIT = 31;
  localparam int unsigned FIRST_UNCORR_BIT = 30;
  localparam int unsigned FIRST_RAM_LSB = ERR_ADDR_W;
  localparam int unsigned CLEAR_ONE_BIT = 8;
  localparam int unsigned CLEAR_ALL_BIT = 9;

  typedef struct packed {
    logic valid;
    logic uncorr;
    logic [RAM_W-1:0] ram;
    logic [ERR_ADDR_W-1:0] addr;
  } first_t;

  logic [NUM_RAMS-1:0] err_valid;
  logic [NUM_RAMS-1:0] err_uncorr;
  logic [NUM_RAMS-1:0][ERR_ADDR_W-1:0] err_addr;
  logic [NUM_RAMS-1:0][COUNT_W-1:0] corr_count;
  logic [NUM_RAMS-1:0][COUNT_W-1:0] uncorr_count;
  first_t first;

  logic [OFFSET_W-1:0] offset;
  logic write;
  logic count_hit;
  logic [RAM_W-1:0] count_index;
  logic [NUM_RAMS-1:0] clear;
  logic first_clear;
  first_t group_pick[GROUP_LEVELS+1][SLOTS];
  first_t group_q[GROUPS];
  first_t top_pick[TOP_LEVELS+1][GROUPS];

  assign offset = {csr_req.addr[OFFSET_W-1:2], 2'b00};
  assign write = csr_req.valid && csr_req.we;
  assign count_hit = (offset >= REG_ECC_COUNT) && (offset < REG_ECC_COUNT_END);
  assign count_index = RAM_W'((offset - REG_ECC_COUNT) >> 2);

  // Decode and read
  always_comb begin
    csr_hit   = 1'b1;
    csr_rdata = '0;
    if (count_hit) begin
      csr_rdata = {uncorr_count[count_index], corr_count[count_index]};
    end else if (offset == REG_ECC_FIRST) begin
      csr_rdata[FIRST_VALID_BIT] = first.valid;
      csr_rdata[FIRST_UNCORR_BIT] = first.uncorr;
      csr_rdata[FIRST_RAM_LSB+:RAM_W] = first.ram;
      csr_rdata[ERR_ADDR_W-1:0] = first.addr;
    end else if (offset != REG_ECC_CLEAR) begin
      csr_hit = 1'b0;
    end
  end

  // Decode the clears
  always_comb begin
    clear = '0;
    if (write && offset == REG_ECC_CLEAR) begin
      if (csr_req.wdata[CLEAR_ALL_BIT]) clear = '1;
      if (csr_req.wdata[CLEAR_ONE_BIT]) clear[csr_req.wdata[RAM_W-1:0]] = 1'b1;
    end
  end

  assign first_clear = write && (offset == REG_ECC_FIRST) && csr_req.wdata[FIRST_VALID_BIT];

  // Register the events on entry, because they come from RAM decoders across the chip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid  <= '0;
      err_uncorr <= '0;
      err_addr   <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_RAMS; i++) begin
        err_valid[i]  <= ram_err[i].valid;
        err_uncorr[i] <= ram_err[i].uncorr;
        err_addr[i]   <= ram_err[i].addr[ERR_ADDR_W-1:0];
      end
    end
  end

  // Count per RAM up to saturation, counting an event in the cycle of a clear after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_count   <= '0;
      uncorr_count <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_RAMS; i++) begin
        if (clear[i]) begin
          corr_count[i]   <= COUNT_W'(err_valid[i] && !err_uncorr[i]);
          uncorr_count[i] <= COUNT_W'(err_valid[i] && err_uncorr[i]);
        end else if (err_valid[i]) begin
          if (!err_uncorr[i] && corr_count[i] != '1) corr_count[i] <= corr_count[i] + 1'b1;
          if (err_uncorr[i] && uncorr_count[i] != '1) uncorr_count[i] <= uncorr_count[i] + 1'b1;
        end
      end
    end
  end

  // Pick the lowest RAM identifier with an event in each group, by pairs
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      group_pick[0][s] = '0;
      if (s < NUM_RAMS) begin
        group_pick[0][s].valid = err_valid[s];
        group_pick[0][s].uncorr = err_uncorr[s];
        group_pick[0][s].ram = RAM_W'(s);
        group_pick[0][s].addr = err_addr[s];
      end
    end
    for (int unsigned level = 1; level <= GROUP_LEVELS; level++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        group_pick[level][s] = '0;
        if (s < (SLOTS >> level)) begin
          group_pick[level][s] = group_pick[level-1][2*s].valid ?
              group_pick[level-1][2*s] : group_pick[level-1][2*s+1];
        end
      end
    end
  end

  // Register the group winners, so that each cycle holds at most four levels of the tree
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned g = 0; g < GROUPS; g++) group_q[g] <= '0;
    end else begin
      for (int unsigned g = 0; g < GROUPS; g++) group_q[g] <= group_pick[GROUP_LEVELS][g];
    end
  end

  // Pick the lowest group with an event
  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) top_pick[0][g] = group_q[g];
    for (int unsigned level = 1; level <= TOP_LEVELS; level++) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        top_pick[level][g] = '0;
        if (g < (GROUPS >> level)) begin
          top_pick[level][g] = top_pick[level-1][2*g].valid ?
              top_pick[level-1][2*g] : top_pick[level-1][2*g+1];
        end
      end
    end
  end

  // Latch the first error until software clears it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first <= '0;
    end else if (!first.valid || first_clear) begin
      first <= top_pick[TOP_LEVELS][0].valid ? top_pick[TOP_LEVELS][0] : '0;
    end
  end

  // Raise the interrupt events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_evt   <= 1'b0;
      uncorr_evt <= 1'b0;
    end else begin
      corr_evt   <= |(err_valid & ~err_uncorr);
      uncorr_evt <= |(err_valid & err_uncorr);
    end
  end

  // Assertions
  a_ram_count :
  assert property (@(posedge clk) NUM_RAMS >= 2 && NUM_RAMS <= SLOTS);
  a_first_fields :
  assert property (@(posedge clk) FIRST_RAM_LSB + RAM_W <= FIRST_UNCORR_BIT);
  a_count_room :
  assert property (@(posedge clk) 32'(REG_ECC_COUNT) + NUM_RAMS * 4 <= (1 << OFFSET_W));
  a_first_held :
  assert property (@(posedge clk) disable iff (!rst_n) first.valid && !first_clear |=> $stable(
      first
  ));
  a_first_is_event :
  assert property (@(posedge clk) disable iff (!rst_n) |err_valid |=> ##1 first.valid);

endmodule
