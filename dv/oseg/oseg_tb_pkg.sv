// Output segmentation testbench model

package oseg_tb_pkg;

  import mzp_pkg::*;

  localparam int POOL_CHUNKS = 8192;

  typedef byte unsigned bytes_t[];

  // One buffered packet: its chain and the bytes stored in DRAM
  class Packet;
    int id;
    int len;
    int chunks[$];
    byte unsigned stored[];
    int first_bad_beat;

    function int stored_bytes();
      return len + 16;
    endfunction

    function int nchunks();
      return (stored_bytes() + 255) / 256;
    endfunction
  endclass

  // A field of the IH, as the interface specification places it
  function automatic logic [127:0] ih_field(logic [127:0] ih, int lsb, int width);
    return (ih >> lsb) & ((128'h1 << width) - 1);
  endfunction

  function automatic logic [127:0] ih_word(byte unsigned stored[]);
    logic [127:0] word;
    for (int k = 0; k < 16; k++) word[8*k+:8] = stored[k];
    return word;
  endfunction

  // Rebuild the IH: descriptor and queue fields replace, reassembly's fields stay
  function automatic logic [127:0] model_ih(logic [127:0] stored_ih, mzp_desc_t desc, mzp_qid_t qid,
                                            bit fabric);
    logic [127:0] ih;
    ih = '0;
    ih[13:0] = desc.len;
    ih[15:14] = stored_ih[15:14];
    ih[17:16] = fabric ? 2'd1 : stored_ih[17:16];
    ih[22:18] = stored_ih[22:18];
    ih[30:23] = stored_ih[30:23];
    ih[35:31] = desc.out_port;
    ih[43:36] = desc.out_if;
    ih[46:44] = desc.cls;
    ih[58:47] = desc.flow_hash;
    ih[72:59] = desc.flow_id;
    ih[88:87] = qid.kind;
    ih[86:73] = qid.index;
    ih[112:89] = stored_ih[112:89];
    ih[117:113] = desc.flags;
    return ih;
  endfunction

  // Bytes that leave on the fabric or the processor port: rebuilt IH and datagram
  function automatic bytes_t outgoing_bytes(Packet packet, mzp_desc_t desc, mzp_qid_t qid,
                                            bit fabric);
    logic [127:0] ih;
    bytes_t out;
    ih  = model_ih(ih_word(packet.stored), desc, qid, fabric);
    out = new[packet.stored_bytes()];
    for (int k = 0; k < packet.stored_bytes(); k++) begin
      out[k] = (k < 16) ? ih[8*k+:8] : packet.stored[k];
    end
    return out;
  endfunction

endpackage
