// Exact match testbench classes

package exact_tb_pkg;

  import mzp_pkg::*;

  localparam int KEY_W = $bits(mzp_flow_key_t);
  localparam int ACTION_W = $bits(mzp_action_t);
  localparam int NUM_BANKS = 4;
  localparam int WALK_LIMIT = 16;
  localparam int ENTRY_W = KEY_W + 1 + ACTION_W + FLOW_W + 1;
  localparam bit [31:0] CRC_POLY = 32'h04C11DB7;

  typedef bit [KEY_W-1:0] key_bits_t;
  typedef bit [ACTION_W-1:0] action_bits_t;

  typedef struct {
    bit egress;
    key_bits_t key;
    action_bits_t action;
  } flow_t;

  typedef struct {
    bit [TBL_ID_W-1:0] table_id;
    int addr;
    bit [TBL_DATA_W-1:0] data;
  } table_write_t;

  function automatic string flow_name(bit egress, key_bits_t key);
    return $sformatf("%0d:%h", egress, key);
  endfunction

  // CRC-32 of the flow key bytes, as resolution computes it for the flow hash
  function automatic bit [31:0] flow_crc(key_bits_t key);
    mzp_flow_key_t k;
    bit [31:0] crc;
    bit [7:0] bytes[$];
    int addr_bytes;
    k = mzp_flow_key_t'(key);
    addr_bytes = k.v6 ? 16 : 4;
    for (int i = 0; i < addr_bytes; i++) bytes.push_back(k.src_addr[127-8*i-:8]);
    for (int i = 0; i < addr_bytes; i++) bytes.push_back(k.dst_addr[127-8*i-:8]);
    bytes.push_back(k.proto);
    bytes.push_back(k.src_l4[15:8]);
    bytes.push_back(k.src_l4[7:0]);
    bytes.push_back(k.dst_l4[15:8]);
    bytes.push_back(k.dst_l4[7:0]);
    crc = 32'hFFFFFFFF;
    foreach (bytes[i]) begin
      crc ^= {bytes[i], 24'd0};
      for (int b = 0; b < 8; b++) crc = crc[31] ? ((crc << 1) ^ CRC_POLY) : (crc << 1);
    end
    return crc;
  endfunction

  function automatic key_bits_t random_key(bit v6);
    mzp_flow_key_t k;
    int pick;
    k = '0;
    k.v6 = v6;
    k.src_addr = {$urandom, $urandom, $urandom, $urandom};
    k.dst_addr = {$urandom, $urandom, $urandom, $urandom};
    if (!v6) begin
      k.src_addr[95:0] = '0;
      k.dst_addr[95:0] = '0;
    end
    pick = $urandom_range(0, 9);
    k.proto = (pick < 5) ? 8'd6 : (pick < 9) ? 8'd17 : (v6 ? 8'd58 : 8'd1);
    if (k.proto == 8'd6 || k.proto == 8'd17) begin
      k.src_l4 = 16'($urandom);
      k.dst_l4 = 16'($urandom);
    end
    return key_bits_t'(k);
  endfunction

  function automatic action_bits_t random_action();
    mzp_action_t action;
    action = '0;
    action.prio = PRIO_W'($urandom);
    action.cls_valid = 1'($urandom);
    action.cls = CLASS_W'($urandom);
    action.kind = mzp_act_kind_e'($urandom_range(0, 4));
    action.arg = 16'($urandom);
    return action_bits_t'(action);
  endfunction

  // Keys that share the bucket bits of the CRC with a base key. The CRC of keys of one length is
  // affine in the key bits, so port changes in the kernel of the bucket bits keep the bucket.
  function automatic void colliding_keys(key_bits_t base, int bucket_w, int count,
                                         ref key_bits_t keys[$]);
    bit [31:0] zero_crc;
    bit [31:0] image[32];
    bit [31:0] basis_image[$];
    bit [31:0] basis_ports[$];
    bit [31:0] kernel[$];
    mzp_flow_key_t k;
    bit [31:0] mask;
    mask = (32'd1 << bucket_w) - 1;
    k = mzp_flow_key_t'(base);
    k.src_l4 = '0;
    k.dst_l4 = '0;
    zero_crc = flow_crc(key_bits_t'(k));
    for (int i = 0; i < 32; i++) begin
      mzp_flow_key_t probe;
      probe = k;
      {probe.src_l4, probe.dst_l4} = 32'd1 << i;
      image[i] = (flow_crc(key_bits_t'(probe)) ^ zero_crc) & mask;
    end
    // Reduce the images and keep the port combinations that cancel
    for (int i = 0; i < 32; i++) begin
      bit [31:0] value;
      bit [31:0] ports;
      value = image[i];
      ports = 32'd1 << i;
      foreach (basis_image[j]) begin
        bit [31:0] top;
        top = basis_image[j] & -basis_image[j];
        if ((value & top) != 0) begin
          value ^= basis_image[j];
          ports ^= basis_ports[j];
        end
      end
      if (value == 0) begin
        kernel.push_back(ports);
      end else begin
        basis_image.push_back(value);
        basis_ports.push_back(ports);
      end
    end
    keys.delete();
    for (int n = 0; n < count; n++) begin
      bit [31:0] ports;
      mzp_flow_key_t member;
      ports = {base[32:17], base[16:1]};
      for (int j = 0; j < kernel.size(); j++) if (n[j]) ports ^= kernel[j];
      member = mzp_flow_key_t'(base);
      {member.src_l4, member.dst_l4} = ports;
      keys.push_back(key_bits_t'(member));
    end
  endfunction

  // Flows by direction and key, and the counters of each flow
  class exact_ref_model;
    flow_t flows[string];
    int ids[string];
    longint unsigned packets[int];
    longint unsigned bytes[int];

    function void add(flow_t flow, int id);
      flows[flow_name(flow.egress, flow.key)] = flow;
      ids[flow_name(flow.egress, flow.key)]   = id;
    endfunction

    function void remove(flow_t flow);
      flows.delete(flow_name(flow.egress, flow.key));
      ids.delete(flow_name(flow.egress, flow.key));
    endfunction

    function bit lookup(bit egress, key_bits_t key, output int id, output action_bits_t action);
      string name;
      name = flow_name(egress, key);
      id = 0;
      action = '0;
      if (!flows.exists(name)) return 1'b0;
      id = ids[name];
      action = flows[name].action;
      return 1'b1;
    endfunction

    function void count(int id, int len);
      if (!packets.exists(id)) begin
        packets[id] = 0;
        bytes[id]   = 0;
      end
      packets[id]++;
      bytes[id] += len;
    endfunction

    function void set_counts(int id, longint unsigned packet_count, longint unsigned byte_count);
      packets[id] = packet_count;
      bytes[id]   = byte_count;
    endfunction
  endclass

  // Chained hash table image, written through the table window
  class exact_table_builder;
    int num_flows;
    int bucket_w;
    flow_t entry[int];
    int next_of[int];
    int head[int];
    bit [1:0] valid_written[int];
    int free_ids[NUM_BANKS][$];
    table_write_t writes[$];

    function new(int num_flows);
      this.num_flows = num_flows;
      bucket_w = $clog2(2 * num_flows);
      for (int id = 0; id < num_flows; id++) free_ids[id%NUM_BANKS].push_back(id);
      foreach (free_ids[b]) free_ids[b].shuffle();
    endfunction

    function int bucket_of(key_bits_t key);
      return int'(flow_crc(key) & ((32'd1 << bucket_w) - 1));
    endfunction

    function int free_count();
      int count;
      count = 0;
      foreach (free_ids[b]) count += free_ids[b].size();
      return count;
    endfunction

    // Take a free identifier in a bank other than the one of the entry that will follow it
    function int alloc(int follower);
      int banks[$];
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (free_ids[b].size() > 0 && (follower < 0 || b != follower % NUM_BANKS))
          banks.push_back(b);
      end
      if (banks.size() == 0) $fatal(1, "builder: no free flow entry");
      banks.shuffle();
      return free_ids[banks[0]].pop_front();
    endfunction

    // A flow can be linked at the head of its chain when a bank other than the head's has room
    function bit can_add(key_bits_t key);
      int bucket;
      bucket = bucket_of(key);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (free_ids[b].size() > 0 && (!head.exists(bucket) || b != head[bucket] % NUM_BANKS))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function void release_id(int id);
      free_ids[id%NUM_BANKS].push_back(id);
    endfunction

    function void chain(int bucket, ref int ids[$]);
      int id;
      ids.delete();
      id = head.exists(bucket) ? head[bucket] : -1;
      while (id >= 0) begin
        ids.push_back(id);
        id = next_of[id];
      end
    endfunction

    // Position from 1 in the chain, or 0 when absent
    function int position(bit egress, key_bits_t key);
      int ids[$];
      chain(bucket_of(key), ids);
      foreach (ids[i]) begin
        if (entry[ids[i]].egress == egress && entry[ids[i]].key == key) return i + 1;
      end
      return 0;
    endfunction

    function int chain_length(key_bits_t key);
      int ids[$];
      chain(bucket_of(key), ids);
      return ids.size();
    endfunction

    function bit [1:0] valid_bits(int bucket);
      int ids[$];
      bit [1:0] bits;
      chain(bucket, ids);
      bits = '0;
      foreach (ids[i]) bits[entry[ids[i]].egress] = 1'b1;
      return bits;
    endfunction

    function bit [TBL_DATA_W-1:0] entry_word(int id);
      bit [ENTRY_W-1:0] word;
      word = {
        next_of[id] >= 0,
        FLOW_W'(next_of[id] < 0 ? 0 : next_of[id]),
        entry[id].action,
        entry[id].egress,
        entry[id].key
      };
      return TBL_DATA_W'(word);
    endfunction

    function bit [TBL_DATA_W-1:0] bucket_word(int bucket, bit [1:0] valid);
      return TBL_DATA_W'({valid, FLOW_W'(head.exists(bucket) ? head[bucket] : 0)});
    endfunction

    function void write_entry(int id);
      writes.push_back('{TBL_EXACT_BASE + 1, id, entry_word(id)});
    endfunction

    function void write_bucket(int bucket);
      valid_written[bucket] = valid_bits(bucket);
      writes.push_back('{TBL_EXACT_BASE, bucket, bucket_word(bucket, valid_written[bucket])});
    endfunction

    // Link a flow at the head of its chain without writes
    function int add(flow_t flow);
      int bucket;
      int id;
      bucket = bucket_of(flow.key);
      id = alloc(head.exists(bucket) ? head[bucket] : -1);
      entry[id] = flow;
      next_of[id] = head.exists(bucket) ? head[bucket] : -1;
      head[bucket] = id;
      return id;
    endfunction

    // Write every entry, then every bucket
    function void build();
      foreach (entry[id]) write_entry(id);
      foreach (head[bucket]) write_bucket(bucket);
    endfunction

    // Write the complete entry, then link it with one bucket write
    function int insert_live(flow_t flow);
      int id;
      id = add(flow);
      write_entry(id);
      write_bucket(bucket_of(flow.key));
      return id;
    endfunction

    // Unlink with one write, then clear a valid bit that no entry needs any more
    function int delete_live(bit egress, key_bits_t key);
      int bucket;
      int ids[$];
      int index;
      int id;
      bucket = bucket_of(key);
      chain(bucket, ids);
      index = -1;
      foreach (ids[i]) begin
        if (entry[ids[i]].egress == egress && entry[ids[i]].key == key) index = i;
      end
      if (index < 0) $fatal(1, "builder: deleting an absent flow");
      id = ids[index];
      if (index == 0) begin
        if (next_of[id] >= 0) head[bucket] = next_of[id];
        else head.delete(bucket);
        entry.delete(id);
        write_bucket(bucket);
      end else begin
        next_of[ids[index-1]] = next_of[id];
        entry.delete(id);
        write_entry(ids[index-1]);
        if (valid_bits(bucket) != valid_written[bucket]) write_bucket(bucket);
      end
      next_of.delete(id);
      return id;
    endfunction
  endclass

endpackage
