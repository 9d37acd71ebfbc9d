-- Buffer manager message model: allocation, spill, fill, commit and release

const
  NCH: 2;
  CPC: 4;        -- chunks per channel
  NCHUNK: 8;
  B: 2;          -- pointers per ring beat
  RBEATS: 2;     -- ring beats per channel
  CDEPTH: 4;     -- cache depth
  LOW: 1;        -- fill below this many cached
  HIGH: 2;       -- spill above this many cached
  RETRY: 1;      -- retries of a failed spill
  RESERVE: 1;    -- first chunks refused at or below this
  NPKT: 1;
  MAXLEN: 3;
  MAXCOPY: 2;

type
  ch_t: 0..NCH-1;
  chunk_t: 0..NCHUNK-1;
  fresh_t: 0..CPC;
  beat_t: 0..RBEATS-1;
  beats_t: 0..RBEATS;
  slot_t: 0..B-1;
  cnt_t: 0..NCHUNK;
  pkt_t: 0..NPKT-1;
  idx_t: 0..MAXLEN-1;
  len_t: 0..MAXLEN;
  copy_t: 0..MAXCOPY;
  tries_t: 0..RETRY;

  beat_state_t: enum { BEAT_EMPTY, BEAT_WRITING, BEAT_FULL, BEAT_READING, BEAT_BAD };
  pkt_state_t: enum { PKT_IDLE, PKT_OPEN, PKT_WAIT, PKT_LIVE, PKT_FREE };

  packet_t: record
    state: pkt_state_t;
    target: len_t;        -- chunks the packet needs
    len: len_t;           -- chunks allocated
    chain: array [idx_t] of chunk_t;
    failed: boolean;      -- a write failed or a chunk was refused
    count: copy_t;        -- copy count in the count RAM
    walk: len_t;          -- chunks already returned by the walk
  end;

var
  fresh: array [ch_t] of fresh_t;
  cached: array [chunk_t] of boolean;
  fill_buf: array [chunk_t] of boolean;
  free_count: array [ch_t] of cnt_t;
  leaked: array [chunk_t] of boolean;

  spill_busy: array [ch_t] of boolean;
  spill_wr: array [ch_t] of boolean;      -- spill write waiting in the memory
  spill_buf: array [ch_t] of array [slot_t] of chunk_t;
  spill_beat: array [ch_t] of beat_t;
  spill_tries: array [ch_t] of tries_t;

  fill_busy: array [ch_t] of boolean;
  fill_beat: array [ch_t] of beat_t;

  ring_head: array [ch_t] of beat_t;
  ring_tail: array [ch_t] of beat_t;
  ring_count: array [ch_t] of beats_t;
  bad: array [ch_t] of array [beat_t] of boolean;
  beat_state: array [ch_t] of array [beat_t] of beat_state_t;
  dram: array [ch_t] of array [beat_t] of array [slot_t] of chunk_t;

  pkt: array [pkt_t] of packet_t;

-- Helpers

function chan(c: chunk_t): ch_t;
begin
  return c % NCH;
end;

function cache_count(ch: ch_t): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for c: chunk_t do
    if cached[c] & chan(c) = ch then n := n + 1; endif;
  endfor;
  return n;
end;

function fill_count(ch: ch_t): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for c: chunk_t do
    if fill_buf[c] & chan(c) = ch then n := n + 1; endif;
  endfor;
  return n;
end;

function bad_count(ch: ch_t): beats_t;
var n: beats_t;
begin
  n := 0;
  for b: beat_t do
    if bad[ch][b] then n := n + 1; endif;
  endfor;
  return n;
end;

-- Step to the next beat that is not bad; a ring of only bad beats stays put
function next_good(ch: ch_t; b: beat_t): beat_t;
var r: beat_t;
begin
  r := (b + 1) % RBEATS;
  for i: beat_t do
    if bad[ch][r] & r != b then r := (r + 1) % RBEATS; endif;
  endfor;
  return r;
end;

procedure leak(c: chunk_t);
begin
  if leaked[c] then error "chunk leaked twice"; endif;
  leaked[c] := true;
end;

procedure give_chunk(p: pkt_t; ch: ch_t; c: chunk_t);
begin
  if !cached[c] | chan(c) != ch then error "allocated chunk not in its cache"; endif;
  cached[c] := false;
  free_count[ch] := free_count[ch] - 1;
  pkt[p].chain[pkt[p].len] := c;
  pkt[p].len := pkt[p].len + 1;
end;

procedure start_free(p: pkt_t);
begin
  pkt[p].state := PKT_FREE;
  pkt[p].walk := 0;
  undefine pkt[p].count;
  undefine pkt[p].failed;
  undefine pkt[p].target;
end;

procedure clear_packet(p: pkt_t);
begin
  undefine pkt[p];
  pkt[p].state := PKT_IDLE;
end;

function place_count(c: chunk_t): 0..16;
var n: 0..16;
begin
  n := 0;
  if c / NCH >= fresh[chan(c)] then n := n + 1; endif;
  if cached[c] then n := n + 1; endif;
  if fill_buf[c] then n := n + 1; endif;
  for s: slot_t do
    if spill_busy[chan(c)] & spill_buf[chan(c)][s] = c then n := n + 1; endif;
  endfor;
  for b: beat_t do
    if beat_state[chan(c)][b] = BEAT_FULL | beat_state[chan(c)][b] = BEAT_READING then
      for s: slot_t do
        if dram[chan(c)][b][s] = c then n := n + 1; endif;
      endfor;
    endif;
  endfor;
  for p: pkt_t do
    if pkt[p].state != PKT_IDLE then
      for i: idx_t do
        if i < pkt[p].len then
          if pkt[p].chain[i] = c & (pkt[p].state != PKT_FREE | i >= pkt[p].walk) then
            n := n + 1;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  return n;
end;

-- Packets from reassembly

ruleset p: pkt_t; n: len_t do
  rule "first chunk"
    pkt[p].state = PKT_IDLE & n > 0
  ==>
  var ch: ch_t;
  begin
    if free_count[1] > free_count[0] then ch := 1; else ch := 0; endif;
    -- a refused first chunk leaves the packet idle, so only grants are rules
    if free_count[ch] > RESERVE & cache_count(ch) > 0 then
      pkt[p].state := PKT_OPEN;
      pkt[p].target := n;
      pkt[p].len := 0;
      pkt[p].failed := false;
      for c: chunk_t do
        if cached[c] & chan(c) = ch & pkt[p].len = 0 then give_chunk(p, ch, c); endif;
      endfor;
    endif;
  end;
endruleset;

ruleset p: pkt_t do
  -- Take the lowest cached chunk, since which one is taken does not matter
  rule "next chunk"
    pkt[p].state = PKT_OPEN & pkt[p].len < pkt[p].target & !pkt[p].failed &
    cache_count(1 - chan(pkt[p].chain[pkt[p].len - 1])) > 0
  ==>
  var ch: ch_t;
  var done: boolean;
  begin
    ch := 1 - chan(pkt[p].chain[pkt[p].len - 1]);
    done := false;
    for c: chunk_t do
      if cached[c] & chan(c) = ch & !done then
        give_chunk(p, ch, c);
        done := true;
      endif;
    endfor;
  end;
endruleset;

ruleset p: pkt_t do
  rule "next chunk refused"
    pkt[p].state = PKT_OPEN & pkt[p].len < pkt[p].target & !pkt[p].failed &
    free_count[1 - chan(pkt[p].chain[pkt[p].len - 1])] = 0
  ==>
  begin
    pkt[p].failed := true;
  end;

  rule "packet end"
    pkt[p].state = PKT_OPEN & (pkt[p].len = pkt[p].target | pkt[p].failed)
  ==>
  begin
    pkt[p].state := PKT_WAIT;
  end;

  -- Packet writes share no state with the ring, so one event answers them all
  rule "a packet write fails"
    pkt[p].state = PKT_WAIT & !pkt[p].failed
  ==>
  begin
    pkt[p].failed := true;
  end;

  rule "drop at commit"
    pkt[p].state = PKT_WAIT & pkt[p].failed
  ==>
  begin
    start_free(p);
  end;
endruleset;

ruleset p: pkt_t; k: copy_t do
  rule "commit and write the copy count"
    pkt[p].state = PKT_WAIT & !pkt[p].failed & k > 0
  ==>
  begin
    pkt[p].state := PKT_LIVE;
    pkt[p].count := k;
    undefine pkt[p].failed;
    undefine pkt[p].target;
  end;
endruleset;

ruleset p: pkt_t do
  rule "release a copy"
    pkt[p].state = PKT_LIVE
  ==>
  begin
    if pkt[p].count = 0 then error "release without a live copy"; endif;
    pkt[p].count := pkt[p].count - 1;
    if pkt[p].count = 0 then start_free(p); endif;
  end;

  -- The walk returns one chunk at a time and waits for room in the cache
  rule "walk one chunk"
    pkt[p].state = PKT_FREE & pkt[p].walk < pkt[p].len &
    cache_count(chan(pkt[p].chain[pkt[p].walk])) < CDEPTH
  ==>
  var c: chunk_t;
  begin
    c := pkt[p].chain[pkt[p].walk];
    if cached[c] | fill_buf[c] | leaked[c] then error "chunk freed twice"; endif;
    cached[c] := true;
    free_count[chan(c)] := free_count[chan(c)] + 1;
    pkt[p].walk := pkt[p].walk + 1;
    if pkt[p].walk = pkt[p].len then clear_packet(p); endif;
  end;

  rule "free an empty chain"
    pkt[p].state = PKT_FREE & pkt[p].len = 0
  ==>
  begin
    clear_packet(p);
  end;
endruleset;

-- Cache feed, spill and fill

ruleset ch: ch_t do
  rule "fresh chunk"
    fresh[ch] < CPC & cache_count(ch) < LOW
  ==>
  begin
    cached[fresh[ch] * NCH + ch] := true;
    fresh[ch] := fresh[ch] + 1;
  end;

  rule "spill issue"
    !spill_busy[ch] & cache_count(ch) > HIGH & ring_count[ch] + bad_count(ch) < RBEATS
  ==>
  var s: 0..B;
  begin
    if beat_state[ch][ring_tail[ch]] != BEAT_EMPTY then error "spill into a beat in use"; endif;
    s := 0;
    for c: chunk_t do
      if cached[c] & chan(c) = ch & s < B then
        spill_buf[ch][s] := c;
        cached[c] := false;
        s := s + 1;
      endif;
    endfor;
    spill_busy[ch] := true;
    spill_wr[ch] := true;
    spill_beat[ch] := ring_tail[ch];
    spill_tries[ch] := 0;
    beat_state[ch][ring_tail[ch]] := BEAT_WRITING;
  end;

  rule "spill write okay"
    spill_wr[ch]
  ==>
  begin
    if !spill_busy[ch] then error "spill response without a spill"; endif;
    dram[ch][spill_beat[ch]] := spill_buf[ch];
    beat_state[ch][spill_beat[ch]] := BEAT_FULL;
    ring_count[ch] := ring_count[ch] + 1;
    ring_tail[ch] := next_good(ch, spill_beat[ch]);
    spill_busy[ch] := false;
    spill_wr[ch] := false;
    undefine spill_buf[ch];
    undefine spill_beat[ch];
    undefine spill_tries[ch];
  end;
endruleset;

ruleset ch: ch_t; landed: boolean do
  -- A failed write may or may not have reached the DRAM
  rule "spill write error"
    spill_wr[ch]
  ==>
  begin
    if !spill_busy[ch] then error "spill response without a spill"; endif;
    if landed then dram[ch][spill_beat[ch]] := spill_buf[ch]; endif;
    if spill_tries[ch] < RETRY then
      spill_tries[ch] := spill_tries[ch] + 1;
    else
      for s: slot_t do leak(spill_buf[ch][s]); endfor;
      free_count[ch] := free_count[ch] - B;
      bad[ch][spill_beat[ch]] := true;
      beat_state[ch][spill_beat[ch]] := BEAT_BAD;
      ring_tail[ch] := next_good(ch, spill_beat[ch]);
      spill_busy[ch] := false;
      spill_wr[ch] := false;
      undefine spill_buf[ch];
      undefine spill_beat[ch];
      undefine spill_tries[ch];
    endif;
  end;
endruleset;

ruleset ch: ch_t do
  rule "fill issue"
    !fill_busy[ch] & fresh[ch] = CPC & cache_count(ch) + fill_count(ch) < LOW &
    ring_count[ch] > 0
  ==>
  begin
    if beat_state[ch][ring_head[ch]] != BEAT_FULL then error "fill of a beat not acknowledged"; endif;
    fill_busy[ch] := true;
    fill_beat[ch] := ring_head[ch];
    beat_state[ch][ring_head[ch]] := BEAT_READING;
  end;

  rule "fill data"
    fill_busy[ch]
  ==>
  var c: chunk_t;
  begin
    for s: slot_t do
      if isundefined(dram[ch][fill_beat[ch]][s]) then error "fill read an unwritten beat"; endif;
      c := dram[ch][fill_beat[ch]][s];
      if fill_buf[c] then error "fill returned a chunk twice"; endif;
      fill_buf[c] := true;
    endfor;
    beat_state[ch][fill_beat[ch]] := BEAT_EMPTY;
    undefine dram[ch][fill_beat[ch]];
    ring_count[ch] := ring_count[ch] - 1;
    ring_head[ch] := next_good(ch, fill_beat[ch]);
    fill_busy[ch] := false;
    undefine fill_beat[ch];
  end;

  rule "fill error"
    fill_busy[ch]
  ==>
  begin
    for s: slot_t do leak(dram[ch][fill_beat[ch]][s]); endfor;
    free_count[ch] := free_count[ch] - B;
    beat_state[ch][fill_beat[ch]] := BEAT_EMPTY;
    undefine dram[ch][fill_beat[ch]];
    ring_count[ch] := ring_count[ch] - 1;
    ring_head[ch] := next_good(ch, fill_beat[ch]);
    fill_busy[ch] := false;
    undefine fill_beat[ch];
  end;
endruleset;

ruleset c: chunk_t do
  rule "fill unpack"
    fill_buf[c] & cache_count(chan(c)) < CDEPTH
  ==>
  begin
    fill_buf[c] := false;
    cached[c] := true;
  end;
endruleset;

startstate
begin
  for ch: ch_t do
    fresh[ch] := 0;
    free_count[ch] := CPC;
    spill_busy[ch] := false;
    spill_wr[ch] := false;
    undefine spill_buf[ch];
    undefine spill_beat[ch];
    undefine spill_tries[ch];
    fill_busy[ch] := false;
    undefine fill_beat[ch];
    ring_head[ch] := 0;
    ring_tail[ch] := 0;
    ring_count[ch] := 0;
    for b: beat_t do
      bad[ch][b] := false;
      beat_state[ch][b] := BEAT_EMPTY;
      undefine dram[ch][b];
    endfor;
  endfor;
  for c: chunk_t do
    cached[c] := false;
    fill_buf[c] := false;
    leaked[c] := false;
  endfor;
  for p: pkt_t do clear_packet(p); endfor;
end;

-- Properties

-- Every chunk sits in exactly one place, or none when it is counted as leaked
invariant "chunk in exactly one place"
  forall c: chunk_t do place_count(c) = (leaked[c] ? 0 : 1) endforall;

invariant "free counter matches the free chunks"
  forall ch: ch_t do
    free_count[ch] = (CPC - fresh[ch]) + cache_count(ch) + fill_count(ch) +
                     B * ring_count[ch] + (spill_busy[ch] ? B : 0)
  endforall;

invariant "ring occupancy fits the good beats"
  forall ch: ch_t do ring_count[ch] + bad_count(ch) <= RBEATS endforall;

invariant "cache never over its depth"
  forall ch: ch_t do cache_count(ch) + fill_count(ch) <= CDEPTH + B endforall;

-- Every open packet can always finish and every chain can be freed
liveness "all packets can finish"
  forall p: pkt_t do pkt[p].state = PKT_IDLE endforall;

-- Reachability of the interesting cases
cover "spill in flight" exists ch: ch_t do spill_busy[ch] endexists;
cover "fill in flight" exists ch: ch_t do fill_busy[ch] endexists;
cover "bad beat" exists ch: ch_t do bad_count(ch) > 0 endexists;
cover "cache empty while its spill is in flight"
  exists ch: ch_t do spill_busy[ch] & cache_count(ch) = 0 endexists;
cover "chunk leaked" exists c: chunk_t do leaked[c] endexists;
