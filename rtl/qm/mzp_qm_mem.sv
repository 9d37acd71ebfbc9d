// Queue manager memories

module mzp_qm_mem
  import mzp_pkg::*;
  import mzp_qm_pkg::*;
#(
    parameter int unsigned NUM_Q = 1184,
    parameter int unsigned NUM_IF = 16,
    parameter int unsigned NUM_DESC = 4096,
    parameter int unsigned RAM_ID_BASE = RAMID_QM_BASE,
    localparam int unsigned QAW = $clog2(NUM_Q),
    localparam int unsigned IFAW = $clog2(NUM_IF),
    localparam int unsigned DAW = $clog2(NUM_DESC),
    localparam int unsigned NUM_RAMS = 6
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  mzp_ram_ctl_t                ram_ctl,
    output mzp_ram_err_t [NUM_RAMS-1:0] ram_err,
    output logic                        init_done,

    // Queue state: reads at A for both slots, enqueue writes at C and dequeue writes at D
    input  logic                    ae_rd,
    input  logic         [ QAW-1:0] ae_q,
    input  logic                    ae_be_rd,
    input  logic         [IFAW-1:0] ae_ifc,
    input  logic                    ad_rd,
    input  logic         [ QAW-1:0] ad_q,
    input  logic                    ad_be_rd,
    input  logic         [IFAW-1:0] ad_ifc,
    input  logic                    erec_wr,
    input  logic         [ QAW-1:0] erec_wr_q,
    input  mzp_qm_erec_t            erec_wdata,
    input  logic                    drec_wr,
    input  logic         [ QAW-1:0] drec_wr_q,
    input  mzp_qm_drec_t            drec_wdata,
    input  logic                    be_in_wr,
    input  logic         [IFAW-1:0] be_in_wr_ifc,
    input  mzp_qm_be_t              be_in_wdata,
    input  logic                    be_out_wr,
    input  logic         [IFAW-1:0] be_out_wr_ifc,
    input  mzp_qm_be_t              be_out_wdata,
    output mzp_qm_erec_t            erec_e_rdata,
    output mzp_qm_erec_t            erec_d_rdata,
    output mzp_qm_drec_t            drec_e_rdata,
    output mzp_qm_drec_t            drec_d_rdata,
    output mzp_qm_be_t              be_in_rdata,
    output mzp_qm_be_t              be_out_e_rdata,
    output mzp_qm_be_t              be_out_d_rdata,

    // Uncorrectable queue state reads, at the read data
    output logic erec_e_uncorr,
    output logic erec_d_uncorr,
    output logic drec_e_uncorr,
    output logic drec_d_uncorr,
    output logic be_in_uncorr,
    output logic be_out_e_uncorr,
    output logic be_out_d_uncorr,

    // Descriptors and links: reads at B with the link word at C and the descriptor at D, writes
    // at C
    input  logic                  desc_rd,
    input  logic        [DAW-1:0] desc_rd_addr,
    input  logic                  desc_wr,
    input  logic        [DAW-1:0] desc_wr_addr,
    input  mzp_desc_t             desc_wdata,
    output mzp_desc_t             desc_rdata,
    output logic                  desc_uncorr,
    input  logic                  link_rd,
    input  logic        [DAW-1:0] link_rd_addr,
    input  logic                  link_wr,
    input  logic        [DAW-1:0] link_wr_addr,
    input  mzp_qm_pkt_t           link_wdata,
    output mzp_qm_pkt_t           link_rdata,
    output logic                  link_uncorr,

    // Free list
    input  logic           free_push,
    input  logic [DAW-1:0] free_push_desc,
    input  logic           free_pop,
    output logic           free_head_valid,
    output logic [DAW-1:0] free_head,
    output logic [  DAW:0] free_count,
    output logic           free_leak
);

  localparam int unsigned RAM_DESC = 0;
  localparam int unsigned RAM_LINK = 1;
  localparam int unsigned RAM_FREE = 2;
  localparam int unsigned RAM_EREC = 3;
  localparam int unsigned RAM_DREC = 4;
  localparam int unsigned RAM_BE = 5;

  mzp_ram_err_t [1:0] erec_err;
  mzp_ram_err_t [1:0] drec_err;
  mzp_ram_err_t [2:0] be_err;
  logic [9:0] ram_init;
  logic [8:0] rvalid_all;
  logic [8:0] corr_all;
  logic [6:0] uncorr_all;
  logic unused_status;

  // Queue state, each record twice so both slots read it in one cycle
  mzp_ram_tp #(
      .DATA_W  ($bits(mzp_qm_erec_t)),
      .DEPTH   (NUM_Q),
      .RAM_ID  (RAM_ID_BASE + RAM_EREC),
      .READ_REG(1'b1)
  ) u_erec_e (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (erec_wr),
      .wr_addr    (erec_wr_q),
      .wr_data    (erec_wdata),
      .rd_en      (ae_rd),
      .rd_addr    (ae_q),
      .rvalid     (rvalid_all[0]),
      .rdata      (erec_e_rdata),
      .rerr_corr  (corr_all[0]),
      .rerr_uncorr(uncorr_all[0]),
      .ctl        (ram_ctl),
      .err        (erec_err[0]),
      .init_done  (ram_init[0])
  );

  mzp_ram_tp #(
      .DATA_W  ($bits(mzp_qm_erec_t)),
      .DEPTH   (NUM_Q),
      .RAM_ID  (RAM_ID_BASE + RAM_EREC),
      .READ_REG(1'b1)
  ) u_erec_d (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (erec_wr),
      .wr_addr    (erec_wr_q),
      .wr_data    (erec_wdata),
      .rd_en      (ad_rd),
      .rd_addr    (ad_q),
      .rvalid     (rvalid_all[1]),
      .rdata      (erec_d_rdata),
      .rerr_corr  (corr_all[1]),
      .rerr_uncorr(uncorr_all[1]),
      .ctl        (ram_ctl),
      .err        (erec_err[1]),
      .init_done  (ram_init[1])
  );

  mzp_ram_tp #(
      .DATA_W  ($bits(mzp_qm_drec_t)),
      .DEPTH   (NUM_Q),
      .RAM_ID  (RAM_ID_BASE + RAM_DREC),
      .READ_REG(1'b1)
  ) u_drec_d (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (drec_wr),
      .wr_addr    (drec_wr_q),
      .wr_data    (drec_wdata),
      .rd_en      (ad_rd),
      .rd_addr    (ad_q),
      .rvalid     (rvalid_all[2]),
      .rdata      (drec_d_rdata),
      .rerr_corr  (corr_all[2]),
      .rerr_uncorr(uncorr_all[2]),
      .ctl        (ram_ctl),
      .err        (drec_err[0]),
      .init_done  (ram_init[2])
  );

  mzp_ram_tp #(
      .DATA_W  ($bits(mzp_qm_drec_t)),
      .DEPTH   (NUM_Q),
      .RAM_ID  (RAM_ID_BASE + RAM_DREC),
      .READ_REG(1'b1)
  ) u_drec_e (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (drec_wr),
      .wr_addr    (drec_wr_q),
      .wr_data    (drec_wdata),
      .rd_en      (ae_rd),
      .rd_addr    (ae_q),
      .rvalid     (rvalid_all[3]),
      .rdata      (drec_e_rdata),
      .rerr_corr  (corr_all[3]),
      .rerr_uncorr(uncorr_all[3]),
      .ctl        (ram_ctl),
      .err        (drec_err[1]),
      .init_done  (ram_init[3])
  );

  // Best-effort chunk counts per interface
  mzp_ram_tp #(
      .DATA_W  ($bits(mzp_qm_be_t)),
      .DEPTH   (NUM_IF),
      .RAM_ID  (RAM_ID_BASE + RAM_BE),
      .READ_REG(1'b1)
  ) u_be_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (be_in_wr),
      .wr_addr    (be_in_wr_ifc),
      .wr_data    (be_in_wdata),
      .rd_en      (ae_be_rd),
      .rd_addr    (ae_ifc),
      .rvalid     (rvalid_all[4]),
      .rdata      (be_in_rdata),
      .rerr_corr  (corr_all[4]),
      .rerr_uncorr(uncorr_all[4]),
      .ctl        (ram_ctl),
      .err        (be_err[0]),
      .init_done  (ram_init[4])
  );

  mzp_ram_tp #(
      .DATA_W  ($bits(mzp_qm_be_t)),
      .DEPTH   (NUM_IF),
      .RAM_ID  (RAM_ID_BASE + RAM_BE),
      .READ_REG(1'b1)
  ) u_be_out_d (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (be_out_wr),
      .wr_addr    (be_out_wr_ifc),
      .wr_data    (be_out_wdata),
      .rd_en      (ad_be_rd),
      .rd_addr    (ad_ifc),
      .rvalid     (rvalid_all[5]),
      .rdata      (be_out_d_rdata),
      .rerr_corr  (corr_all[5]),
      .rerr_uncorr(uncorr_all[5]),
      .ctl        (ram_ctl),
      .err        (be_err[1]),
      .init_done  (ram_init[5])
  );

  mzp_ram_tp #(
      .DATA_W  ($bits(mzp_qm_be_t)),
      .DEPTH   (NUM_IF),
      .RAM_ID  (RAM_ID_BASE + RAM_BE),
      .READ_REG(1'b1)
  ) u_be_out_e (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (be_out_wr),
      .wr_addr    (be_out_wr_ifc),
      .wr_data    (be_out_wdata),
      .rd_en      (ae_be_rd),
      .rd_addr    (ae_ifc),
      .rvalid     (rvalid_all[6]),
      .rdata      (be_out_e_rdata),
      .rerr_corr  (corr_all[6]),
      .rerr_uncorr(uncorr_all[6]),
      .ctl        (ram_ctl),
      .err        (be_err[2]),
      .init_done  (ram_init[6])
  );

  // Descriptors, and for each the packet two places behind it in its queue
  mzp_ram_tp #(
      .DATA_W  ($bits(mzp_desc_t)),
      .DEPTH   (NUM_DESC),
      .RAM_ID  (RAM_ID_BASE + RAM_DESC),
      .READ_REG(1'b1)
  ) u_desc (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (desc_wr),
      .wr_addr    (desc_wr_addr),
      .wr_data    (desc_wdata),
      .rd_en      (desc_rd),
      .rd_addr    (desc_rd_addr),
      .rvalid     (rvalid_all[7]),
      .rdata      (desc_rdata),
      .rerr_corr  (corr_all[7]),
      .rerr_uncorr(desc_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_DESC]),
      .init_done  (ram_init[7])
  );

  mzp_ram_tp #(
      .DATA_W($bits(mzp_qm_pkt_t)),
      .DEPTH (NUM_DESC),
      .RAM_ID(RAM_ID_BASE + RAM_LINK)
  ) u_link (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (link_wr),
      .wr_addr    (link_wr_addr),
      .wr_data    (link_wdata),
      .rd_en      (link_rd),
      .rd_addr    (link_rd_addr),
      .rvalid     (rvalid_all[8]),
      .rdata      (link_rdata),
      .rerr_corr  (corr_all[8]),
      .rerr_uncorr(link_uncorr),
      .ctl        (ram_ctl),
      .err        (ram_err[RAM_LINK]),
      .init_done  (ram_init[8])
  );

  mzp_qm_free #(
      .NUM_DESC(NUM_DESC),
      .RAM_ID  (RAM_ID_BASE + RAM_FREE)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .ram_ctl   (ram_ctl),
      .ram_err   (ram_err[RAM_FREE]),
      .init_done (ram_init[9]),
      .push      (free_push),
      .push_desc (free_push_desc),
      .pop       (free_pop),
      .head_valid(free_head_valid),
      .head      (free_head),
      .count     (free_count),
      .leak      (free_leak)
  );

  assign init_done = &ram_init;

  // Leave the other read status to the error report, which covers every read
  assign unused_status = ^{rvalid_all, corr_all};

  // Pass the queue state errors on to the slots
  assign erec_e_uncorr = uncorr_all[0];
  assign erec_d_uncorr = uncorr_all[1];
  assign drec_d_uncorr = uncorr_all[2];
  assign drec_e_uncorr = uncorr_all[3];
  assign be_in_uncorr = uncorr_all[4];
  assign be_out_d_uncorr = uncorr_all[5];
  assign be_out_e_uncorr = uncorr_all[6];

  // Report one error per record kind
  assign ram_err[RAM_EREC] = erec_err[0].valid ? erec_err[0] : erec_err[1];
  assign ram_err[RAM_DREC] = drec_err[0].valid ? drec_err[0] : drec_err[1];
  assign ram_err[RAM_BE] = be_err[0].valid ? be_err[0] : (be_err[1].valid ? be_err[1] : be_err[2]);

  // Assertions
  a_one_link_write :
  assert property (@(posedge clk) disable iff (!rst_n) link_wr |-> desc_wr)
  else $error("mzp_qm_mem: a link word written without its descriptor");
  a_free_pop :
  assert property (@(posedge clk) disable iff (!rst_n) free_pop |-> free_head_valid);

endmodule
