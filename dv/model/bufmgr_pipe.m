-- Buffer manager cycle model: count and release pipeline with the chain walk

const
  NCHUNK: 4;
  NPKT: 2;
  MAXLEN: 2;
  MAXCOPY: 2;
  NSRC: 2;        -- release sources; input NSRC is the count write
  FQ: 2;          -- chain free queue depth
  FORWARD: true;  -- forward the write of stage 2 into stage 1
  RAM_FORWARD: true; -- the RAM returns the word written in the cycle of the read

type
  chunk_t: 0..NCHUNK-1;
  pkt_t: 0..NPKT-1;
  len_t: 1..MAXLEN;
  copy_t: 0..MAXCOPY;
  src_t: 0..NSRC-1;
  in_t: 0..NSRC;
  fq_t: 0..FQ;
  fqi_t: 0..FQ-1;

  op_kind_t: enum { OP_COUNT, OP_REL, OP_DIRECT };
  pkt_state_t: enum { PKT_IDLE, PKT_ALLOC, PKT_COUNTED, PKT_DROPPED, PKT_FREEING };

  op_t: record
    kind: op_kind_t;
    pkt: pkt_t;           -- ghost: the packet the operation belongs to
    head: chunk_t;
    len: len_t;
    count: copy_t;        -- count write value
  end;

  stage_t: record
    valid: boolean;
    op: op_t;
    rdata: copy_t;        -- stage 1: count read in stage 0
    value: copy_t;        -- stage 2: count to write
    frees: boolean;       -- stage 2: the chain is freed
  end;

  packet_t: record
    state: pkt_state_t;
    head: chunk_t;
    len: len_t;
    second: chunk_t;      -- ghost: second chunk of a two-chunk chain
    copies: copy_t;       -- copy count written
    unsent: copy_t;       -- copies not yet released by a source
    counted: copy_t;      -- releases that have passed stage 1
  end;

var
  free: array [chunk_t] of boolean;
  link: array [chunk_t] of chunk_t;
  count_ram: array [chunk_t] of copy_t;
  pkt: array [pkt_t] of packet_t;

  in_valid: array [in_t] of boolean;
  in_op: array [in_t] of op_t;

  s1: stage_t;
  s2: stage_t;

  fq: array [fqi_t] of op_t;
  fq_count: fq_t;

  walk_busy: boolean;
  walk_pkt: pkt_t;
  walk_cur: chunk_t;
  walk_left: len_t;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.valid := false;
end;

-- Environment: allocation, count writes and releases

-- Take the lowest free chunks, since which ones are taken does not matter
ruleset p: pkt_t; n: len_t do
  rule "allocate a chain"
    pkt[p].state = PKT_IDLE &
    (exists c: chunk_t do free[c] endexists) &
    (n = 1 | exists c: chunk_t do exists d: chunk_t do c != d & free[c] & free[d] endexists endexists)
  ==>
  var got: 0..MAXLEN;
  var last: chunk_t;
  begin
    got := 0;
    for c: chunk_t do
      if free[c] & got < n then
        free[c] := false;
        if got = 0 then
          pkt[p].head := c;
        else
          link[last] := c;
          pkt[p].second := c;
        endif;
        last := c;
        got := got + 1;
      endif;
    endfor;
    pkt[p].state := PKT_ALLOC;
    pkt[p].len := n;
  end;
endruleset;

ruleset p: pkt_t; k: copy_t do
  rule "count write"
    pkt[p].state = PKT_ALLOC & !in_valid[NSRC] & k > 0
  ==>
  begin
    in_valid[NSRC] := true;
    in_op[NSRC].kind := OP_COUNT;
    in_op[NSRC].pkt := p;
    in_op[NSRC].head := pkt[p].head;
    in_op[NSRC].len := pkt[p].len;
    in_op[NSRC].count := k;
    pkt[p].copies := k;
    pkt[p].unsent := k;
    pkt[p].counted := 0;
  end;
endruleset;

ruleset p: pkt_t; s: src_t do
  -- A copy exists only once its count write was accepted
  rule "release a copy"
    pkt[p].state = PKT_COUNTED & pkt[p].unsent > 0 & !in_valid[s]
  ==>
  begin
    in_valid[s] := true;
    in_op[s].kind := OP_REL;
    in_op[s].pkt := p;
    in_op[s].head := pkt[p].head;
    in_op[s].len := pkt[p].len;
    undefine in_op[s].count;
    pkt[p].unsent := pkt[p].unsent - 1;
  end;

  rule "direct release"
    pkt[p].state = PKT_ALLOC & !in_valid[s] &
    !(in_valid[NSRC] & in_op[NSRC].pkt = p)
  ==>
  begin
    in_valid[s] := true;
    in_op[s].kind := OP_DIRECT;
    in_op[s].pkt := p;
    in_op[s].head := pkt[p].head;
    in_op[s].len := pkt[p].len;
    undefine in_op[s].count;
    pkt[p].state := PKT_DROPPED;
  end;
endruleset;

-- One clock cycle. The arbiter may take any valid input, or none when the
-- free queue could overflow.

ruleset pick: in_t; take: boolean do
  rule "clock"
    !take | in_valid[pick]
  ==>
  var room: boolean;
  var old: copy_t;
  var n1: stage_t;
  var n2: stage_t;
  var c: chunk_t;
  var before: copy_t;
  begin
    if take & in_valid[pick] & in_op[pick].kind = OP_REL then
      before := count_ram[in_op[pick].head];
    endif;
    room := fq_count + (s1.valid ? 1 : 0) + (s2.valid ? 1 : 0) < FQ;

    -- Walk one chunk of the chain at the queue head
    if walk_busy then
      c := walk_cur;
      if free[c] then error "chunk freed twice"; endif;
      free[c] := true;
      if walk_left = 1 then
        pkt[walk_pkt].state := PKT_IDLE;
        undefine pkt[walk_pkt].head;
        undefine pkt[walk_pkt].len;
        undefine pkt[walk_pkt].second;
        undefine pkt[walk_pkt].copies;
        undefine pkt[walk_pkt].unsent;
        undefine pkt[walk_pkt].counted;
        walk_busy := false;
        undefine walk_pkt;
        undefine walk_cur;
        undefine walk_left;
      else
        -- Read the link in the cycle the chunk is returned, before it can be reused
        walk_cur := link[c];
        walk_left := walk_left - 1;
        undefine link[c];
      endif;
    elsif fq_count > 0 then
      walk_busy := true;
      walk_pkt := fq[0].pkt;
      walk_cur := fq[0].head;
      walk_left := fq[0].len;
      for i: fqi_t do
        if i < FQ - 1 then fq[i] := fq[i + 1]; endif;
      endfor;
      undefine fq[FQ - 1];
      fq_count := fq_count - 1;
    endif;

    -- Stage 2 writes the count and queues a freed chain
    if s2.valid then
      if s2.op.kind != OP_DIRECT then count_ram[s2.op.head] := s2.value; endif;
      if s2.frees then
        if fq_count = FQ then error "free queue overflow"; endif;
        fq[fq_count] := s2.op;
        fq_count := fq_count + 1;
      endif;
    endif;

    -- Stage 1 computes the new count, forwarding from stage 2
    clear_stage(n2);
    if s1.valid then
      n2.valid := true;
      n2.op := s1.op;
      n2.frees := false;
      switch s1.op.kind
      case OP_COUNT:
        n2.value := s1.op.count;
      case OP_DIRECT:
        n2.frees := true;
        pkt[s1.op.pkt].state := PKT_FREEING;
      case OP_REL:
        old := s1.rdata;
        if FORWARD & s2.valid & s2.op.kind != OP_DIRECT & s2.op.head = s1.op.head then
          old := s2.value;
        endif;
        if old != pkt[s1.op.pkt].copies - pkt[s1.op.pkt].counted then
          error "release saw a stale copy count";
        endif;
        if old = 0 then error "release of a packet with no copies left"; endif;
        n2.value := old - 1;
        pkt[s1.op.pkt].counted := pkt[s1.op.pkt].counted + 1;
        if old = 1 then
          if pkt[s1.op.pkt].unsent != 0 then error "chain freed before its last copy"; endif;
          n2.frees := true;
          pkt[s1.op.pkt].state := PKT_FREEING;
        endif;
      endswitch;
    endif;

    -- Stage 0 takes one input and reads its count; the RAM returns a write of this cycle
    clear_stage(n1);
    if take & room then
      n1.valid := true;
      n1.op := in_op[pick];
      if in_op[pick].kind = OP_REL then
        if RAM_FORWARD then n1.rdata := count_ram[in_op[pick].head]; else n1.rdata := before; endif;
      endif;
      if in_op[pick].kind = OP_COUNT then
        pkt[in_op[pick].pkt].state := PKT_COUNTED;
      endif;
      in_valid[pick] := false;
      undefine in_op[pick];
    endif;

    s1 := n1;
    s2 := n2;
  end;
endruleset;

startstate
begin
  for c: chunk_t do
    free[c] := true;
    undefine link[c];
    count_ram[c] := 0;
  endfor;
  for p: pkt_t do
    undefine pkt[p];
    pkt[p].state := PKT_IDLE;
  endfor;
  for i: in_t do
    in_valid[i] := false;
    undefine in_op[i];
  endfor;
  clear_stage(s1);
  clear_stage(s2);
  undefine fq;
  fq_count := 0;
  walk_busy := false;
  undefine walk_pkt;
  undefine walk_cur;
  undefine walk_left;
end;

-- Every chunk is free or in exactly one live chain
invariant "chunk owned once"
  forall c: chunk_t do
    (free[c] ? 1 : 0) +
    (exists p: pkt_t do
       pkt[p].state != PKT_IDLE &
       (pkt[p].head = c | pkt[p].len = 2 & pkt[p].second = c) &
       !(walk_busy & walk_pkt = p & walk_left = 1 & pkt[p].len = 2 & pkt[p].head = c)
     endexists ? 1 : 0) = 1
  endforall;

-- Every packet is eventually freed and the pipeline drains
liveness "pipeline drains"
  forall p: pkt_t do pkt[p].state = PKT_IDLE endforall & !s1.valid & !s2.valid &
  fq_count = 0 & !walk_busy;
