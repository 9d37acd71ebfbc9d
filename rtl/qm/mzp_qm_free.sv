// Free descriptor list

module mzp_qm_free #(
    parameter int unsigned NUM_DESC = 65536,
    parameter int unsigned RAM_ID = 0,
    localparam int unsigned DAW = $clog2(NUM_DESC),
    localparam int unsigned CW = DAW + 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  mzp_pkg::mzp_ram_ctl_t           ram_ctl,
    output mzp_pkg::mzp_ram_err_t           ram_err,
    output logic                            init_done,
    input  logic                            push,
    input  logic                  [DAW-1:0] push_desc,
    input  logic                            pop,
    output logic                            head_valid,
    output logic                  [DAW-1:0] head,
    output logic                  [ CW-1:0] count,
    output logic                            leak
);

  localparam int unsigned PF_DEPTH = 4;
  localparam int unsigned PF_AW = 2;
  localparam int unsigned PF_CW = 3;

  logic [DAW-1:0] prefetch[PF_DEPTH];
  logic [PF_AW-1:0] pf_wr_ptr;
  logic [PF_AW-1:0] pf_rd_ptr;
  logic [PF_CW-1:0] pf_count;

  logic [CW-1:0] fresh_next;
  logic fresh_left;
  logic [DAW-1:0] ram_wr_ptr;
  logic [DAW-1:0] ram_rd_ptr;
  logic [CW-1:0] ram_count;
  logic read_q;

  logic push_q;
  logic [DAW-1:0] push_q_desc;
  logic take;
  logic fill_fresh;
  logic ram_read;
  logic bypass;
  logic ram_write;
  logic arrive;
  logic arrive_bad;
  logic [DAW-1:0] arrive_desc;
  logic [PF_CW-1:0] committed;
  logic [1:0] pf_writes;
  logic ram_rvalid;
  logic ram_corr;
  logic ram_uncorr;
  logic unused_status;
  logic [DAW-1:0] ram_rdata;

  assign fresh_left = (fresh_next < CW'(NUM_DESC));
  assign committed = pf_count + PF_CW'(read_q);

  // Refill from fresh descriptors first, then from the ring
  assign fill_fresh = fresh_left && (committed < PF_CW'(PF_DEPTH));
  assign ram_read = !fresh_left && (ram_count != '0) && (committed < PF_CW'(PF_DEPTH));

  // Keep a returned descriptor on chip while the prefetch has room. A returned descriptor waits
  // one cycle in push_q, so the ring's enables come from flops and not from admission.
  // With the prefetch empty it always stays on chip, and a pop in that cycle takes it directly.
  assign take = pop && (pf_count == '0);
  assign bypass = push_q && ((pf_count == '0) || ((ram_count == '0) && !ram_read &&
      ((committed + PF_CW'(fill_fresh)) < PF_CW'(PF_DEPTH))));
  assign ram_write = push_q && !bypass;

  assign arrive = read_q && !ram_uncorr;
  assign arrive_bad = read_q && ram_uncorr;
  assign arrive_desc = fill_fresh ? DAW'(fresh_next) : ram_rdata;
  assign pf_writes = {1'b0, fill_fresh || arrive} + {1'b0, bypass && !take};

  mzp_ram_tp #(
      .DATA_W(DAW),
      .DEPTH (NUM_DESC),
      .RAM_ID(RAM_ID)
  ) u_ring (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (ram_write),
      .wr_addr    (ram_wr_ptr),
      .wr_data    (push_q_desc),
      .rd_en      (ram_read),
      .rd_addr    (ram_rd_ptr),
      .rvalid     (ram_rvalid),
      .rdata      (ram_rdata),
      .rerr_corr  (ram_corr),
      .rerr_uncorr(ram_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err),
      .init_done  (init_done)
  );

  // Write the prefetch entries, refill ahead of a bypass
  always_ff @(posedge clk) begin
    if (fill_fresh || arrive) prefetch[pf_wr_ptr] <= arrive_desc;
    if (bypass && !take)
      prefetch[(fill_fresh||arrive)?PF_AW'(pf_wr_ptr+1'b1) : pf_wr_ptr] <= push_q_desc;
  end

  // Track pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_wr_ptr   <= '0;
      pf_rd_ptr   <= '0;
      pf_count    <= '0;
      fresh_next  <= '0;
      ram_wr_ptr  <= '0;
      ram_rd_ptr  <= '0;
      ram_count   <= '0;
      read_q      <= 1'b0;
      push_q      <= 1'b0;
      push_q_desc <= '0;
      count       <= CW'(NUM_DESC);
    end else begin
      push_q <= push;
      push_q_desc <= push_desc;
      pf_wr_ptr <= PF_AW'(pf_wr_ptr + PF_AW'(pf_writes));
      if (pop && !take) pf_rd_ptr <= PF_AW'(pf_rd_ptr + 1'b1);
      pf_count <= pf_count + PF_CW'(pf_writes) - PF_CW'(pop && !take);
      if (fill_fresh) fresh_next <= fresh_next + 1'b1;
      if (ram_write) ram_wr_ptr <= (ram_wr_ptr == DAW'(NUM_DESC - 1)) ? '0 : ram_wr_ptr + 1'b1;
      if (ram_read) ram_rd_ptr <= (ram_rd_ptr == DAW'(NUM_DESC - 1)) ? '0 : ram_rd_ptr + 1'b1;
      ram_count <= ram_count + CW'(ram_write) - CW'(ram_read);
      read_q <= ram_read;
      count <= count + CW'(push) - CW'(pop) - CW'(arrive_bad);
    end
  end

  assign head_valid = (pf_count != '0) || push_q;
  assign head = (pf_count != '0) ? prefetch[pf_rd_ptr] : push_q_desc;
  assign leak = arrive_bad;
  assign unused_status = ram_rvalid ^ ram_corr;

  // Assertions
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("mzp_qm_free: pop of an empty prefetch");
  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (32'(pf_count) + 32'(read_q)) <= PF_DEPTH);
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= CW'(NUM_DESC));
  a_count_has_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count != '0) && (fresh_next >= CW'(PF_DEPTH)) |-> head_valid)
  else $error("mzp_qm_free: free descriptors but none at the head");
  a_fill_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_fresh && read_q));

endmodule
