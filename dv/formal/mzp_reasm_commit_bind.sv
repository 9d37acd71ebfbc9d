// Reassembly commit properties

bind mzp_reasm mzp_reasm_commit_props #(
    .NUM_CHUNKS(CFG.num_chunks),
    .NUM_IF    (CFG.num_if)
) u_commit_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_req_valid(alloc_req_valid),
    .alloc_req_ready(alloc_req_ready),
    .alloc_req      (alloc_req),
    .alloc_rsp_valid(alloc_rsp_valid),
    .alloc_rsp      (alloc_rsp),
    .chunk_wr_valid (chunk_wr_valid),
    .chunk_wr_ready (chunk_wr_ready),
    .chunk_wr       (chunk_wr),
    .wr_rsp_valid   (wr_rsp_valid),
    .wr_rsp         (wr_rsp),
    .hdr_rec_valid  (hdr_rec_valid),
    .hdr_rec_ready  (hdr_rec_ready),
    .hdr_rec        (hdr_rec)
);
