// Port cover points of the top

module mzp_top_cover
  import mzp_pkg::*;
#(
    parameter mzp_cfg_t CFG = MZP_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic irq,
    mzp_axis_if line_rx,
    mzp_axis_if line_tx,
    mzp_axis_if proc_rx,
    mzp_axis_if proc_tx,
    mzp_fab_if fab,
    mzp_axi_if mem0,
    mzp_axi_if mem1
);

  localparam int NUM_IF = CFG.num_if;
  localparam int NUM_PORTS = CFG.num_fab_ports;
  localparam int READS = CFG.rd_outstanding;

  covergroup cg_top_line_rx with function sample (int len, bit abort, bit interleaved);
    cp_len: coverpoint len {
      bins runt = {[1:19]};
      bins short = {[20:64]};
      bins mid_size = {[65:1500]};
      bins long = {[1501:9216]};
      bins over = {[9217:$]};
    }
    cp_abort: coverpoint abort {bins whole = {1'b0}; bins aborted = {1'b1};}
    cp_interleaved: coverpoint interleaved {bins alone = {1'b0}; bins interleaved = {1'b1};}
  endgroup

  covergroup cg_top_line_tx with function sample (int len, bit bad, int out_if);
    cp_len: coverpoint len {
      bins short = {[20:64]};
      bins mid_size = {[65:1500]};
      bins long = {[1501:9216]};
    }
    cp_bad: coverpoint bad {bins clean = {1'b0}; bins bad = {1'b1};}
    cp_if: coverpoint out_if {bins first = {0}; bins middle = {[1:NUM_IF-2]}; bins last = {NUM_IF-1};}
  endgroup

  covergroup cg_top_proc with function sample (bit transmit, int len, bit bad);
    cp_direction: coverpoint transmit {bins receive = {1'b0}; bins transmit = {1'b1};}
    cp_len: coverpoint len {
      bins short = {[36:80]};
      bins mid_size = {[81:1516]};
      bins long = {[1517:9232]};
    }
    x_direction_len: cross cp_direction, cp_len;
    cp_bad: coverpoint bad {bins clean = {1'b0}; bins marked = {1'b1};}
  endgroup

  covergroup cg_top_fabric with function sample (bit transmit, bit control, bit err, int dst);
    cp_direction: coverpoint transmit {bins receive = {1'b0}; bins transmit = {1'b1};}
    cp_type: coverpoint control {bins data = {1'b0}; bins control = {1'b1};}
    x_direction_type: cross cp_direction, cp_type;
    cp_rx_err: coverpoint err iff (!transmit) {bins clean = {1'b0}; bins error = {1'b1};}
    cp_tx_dst: coverpoint dst iff (transmit) {
      bins first = {0};
      bins middle = {[1:NUM_PORTS-2]};
      bins last = {NUM_PORTS-1};
    }
  endgroup

  covergroup cg_top_dram_read with function sample (bit chan, int in_flight);
    cp_chan: coverpoint chan {bins chan0 = {1'b0}; bins chan1 = {1'b1};}
    cp_in_flight: coverpoint in_flight {
      bins one = {1};
      bins some = {[2:READS/2]};
      bins many = {[READS/2+1:READS-1]};
      bins all = {READS};
    }
  endgroup

  covergroup cg_top_dram_response with function sample (bit chan, bit write, bit err,
                                                        bit reordered);
    cp_chan: coverpoint chan {bins chan0 = {1'b0}; bins chan1 = {1'b1};}
    cp_kind: coverpoint {write, err} {
      bins read_okay = {2'b00};
      bins read_error = {2'b01};
      bins write_okay = {2'b10};
      bins write_error = {2'b11};
    }
    x_chan_kind: cross cp_chan, cp_kind;
    cp_reordered: coverpoint reordered iff (!write) {bins in_order = {1'b0}; bins reordered = {1'b1};}
  endgroup

  cg_top_line_rx cover_line_rx = new;
  cg_top_line_tx cover_line_tx = new;
  cg_top_proc cover_proc = new;
  cg_top_fabric cover_fabric = new;
  cg_top_dram_read cover_dram_read = new;
  cg_top_dram_response cover_dram_response = new;

  // Open packets of the line input, by interface
  int rx_bytes[NUM_IF];
  bit rx_open[NUM_IF];
  bit rx_abort[NUM_IF];
  int rx_open_count;
  int tx_bytes;
  int proc_rx_bytes;
  int proc_tx_bytes;
  bit proc_tx_bad;
  logic [MEM_ID_W-1:0] read_ids[2][$];

  function automatic int keep_bytes(logic [LINE_DATA_W/8-1:0] keep);
    return $countones(keep);
  endfunction

  // Reads in flight and the order of their returns on one channel
  function automatic void dram_channel(bit chan, logic arvalid, logic arready,
                                       logic [MEM_ID_W-1:0] arid, logic rvalid, logic rready,
                                       logic rlast, logic [MEM_ID_W-1:0] rid, logic [1:0] rresp,
                                       logic bvalid, logic bready, logic [1:0] bresp);
    if (rvalid && rready && rlast) begin
      bit reordered;
      reordered = read_ids[chan].size() > 0 && read_ids[chan][0] != rid;
      cover_dram_response.sample(chan, 1'b0, rresp[1], reordered);
      foreach (read_ids[chan][i]) begin
        if (read_ids[chan][i] == rid) begin
          read_ids[chan].delete(i);
          break;
        end
      end
    end
    if (arvalid && arready) begin
      read_ids[chan].push_back(arid);
      cover_dram_read.sample(chan, read_ids[chan].size());
    end
    if (bvalid && bready) cover_dram_response.sample(chan, 1'b1, bresp[1], 1'b0);
  endfunction

  // Sample between the edges, where the agents' signals have settled
  always @(negedge clk) begin
    if (!rst_n) begin
      foreach (rx_open[i]) begin
        rx_open[i] = 1'b0;
        rx_bytes[i] = 0;
        rx_abort[i] = 1'b0;
      end
      rx_open_count = 0;
      tx_bytes = 0;
      proc_rx_bytes = 0;
      proc_tx_bytes = 0;
      proc_tx_bad = 1'b0;
      read_ids[0].delete();
      read_ids[1].delete();
    end else begin
      if (line_rx.tvalid && line_rx.tready) begin
        int i;
        bit interleaved;
        i = int'(line_rx.tid);
        interleaved = rx_open_count > int'(rx_open[i]);
        if (!rx_open[i]) rx_open_count++;
        rx_open[i] = 1'b1;
        rx_bytes[i] += keep_bytes(line_rx.tkeep);
        rx_abort[i] |= line_rx.tuser;
        if (line_rx.tlast) begin
          cover_line_rx.sample(rx_bytes[i], rx_abort[i], interleaved);
          rx_open[i] = 1'b0;
          rx_open_count--;
          rx_bytes[i] = 0;
          rx_abort[i] = 1'b0;
        end
      end
      if (line_tx.tvalid && line_tx.tready) begin
        tx_bytes += keep_bytes(line_tx.tkeep);
        if (line_tx.tlast) begin
          cover_line_tx.sample(tx_bytes, line_tx.tuser, int'(line_tx.tid));
          tx_bytes = 0;
        end
      end
      if (proc_rx.tvalid && proc_rx.tready) begin
        proc_rx_bytes += $countones(proc_rx.tkeep);
        if (proc_rx.tlast) begin
          cover_proc.sample(1'b0, proc_rx_bytes, 1'b0);
          proc_rx_bytes = 0;
        end
      end
      if (proc_tx.tvalid && proc_tx.tready) begin
        proc_tx_bytes += $countones(proc_tx.tkeep);
        proc_tx_bad |= proc_tx.tuser;
        if (proc_tx.tlast) begin
          cover_proc.sample(1'b1, proc_tx_bytes, proc_tx_bad);
          proc_tx_bytes = 0;
          proc_tx_bad = 1'b0;
        end
      end
      if (fab.rx_valid) begin
        mzp_cell_hdr_t hdr;
        hdr = mzp_cell_hdr_t'(fab.rx_hdr);
        cover_fabric.sample(1'b0, hdr.ctype == CELL_CTRL, hdr.err, int'(hdr.dst));
      end
      if (fab.tx_valid) begin
        mzp_cell_hdr_t hdr;
        hdr = mzp_cell_hdr_t'(fab.tx_hdr);
        cover_fabric.sample(1'b1, hdr.ctype == CELL_CTRL, hdr.err, int'(hdr.dst));
      end
      dram_channel(1'b0, mem0.arvalid, mem0.arready, mem0.arid, mem0.rvalid, mem0.rready,
                   mem0.rlast, mem0.rid, mem0.rresp, mem0.bvalid, mem0.bready, mem0.bresp);
      dram_channel(1'b1, mem1.arvalid, mem1.arready, mem1.arid, mem1.rvalid, mem1.rready,
                   mem1.rlast, mem1.rid, mem1.rresp, mem1.bvalid, mem1.bready, mem1.bresp);
    end
  end

  c_top_line_rx_held :
  cover property (@(posedge clk) disable iff (!rst_n) fab.link_up && line_rx.tvalid && !line_rx.tready);
  c_top_line_tx_held :
  cover property (@(posedge clk) disable iff (!rst_n) line_tx.tvalid && !line_tx.tready);
  c_top_irq_raised :
  cover property (@(posedge clk) disable iff (!rst_n) !irq ##1 irq);

endmodule
