-- Fabric rate exchange between two inputs and one output

const
  NIN: 2;
  CAP: 4;        -- output capacity
  UNKNOWN: 4;    -- bound on an input that the output knows nothing about
  NPER: 4;       -- set numbers wrap here (256 in the design)
  HIST: 2;       -- sets the output keeps for the echo rule (four)
  FALL: 2;       -- silent periods before fallback (four in the design)
  LATE: 1;       -- periods a cell can be late (a crossing of up to 16 periods)
  COUNTED: 5;    -- silent periods before the output counts an input at base (24)
  ZERO: 3;       -- silent periods before an input applies zero (16)
  RESTART: 3;    -- periods after its reset before an output releases without every zero (16)
  REPORT: 2;     -- periods a set carries its report numbers (64)
  WRAP: 6;       -- report numbers wrap here, and the count since a write stops at WRAP - 1 (256)
  WAIT: 7;       -- bound on periods without a release once no cell is lost

type
  in_t: 0..NIN-1;
  rate_t: 0..CAP;
  sum_t: 0..2 * CAP;
  per_t: 0..NPER-1;
  age_t: 0..HIST;
  dist_t: 0..NPER-1;
  osil_t: 0..COUNTED;
  isil_t: 0..ZERO;
  restart_t: 0..RESTART;
  held_t: 0..REPORT;
  report_t: 0..WRAP-1;   -- age of a report by its input's period counter, WRAP - 1 when older
  count_t: 0..WRAP-1;
  level_t: 0..1;         -- which of its two reservations an input has written
  wait_t: 0..WAIT;
  depth_t: 0..LATE + 1;
  slot_t: 0..LATE;

  down_t: record
    per: per_t;
    rate: rate_t;
    released: boolean;   -- the set is released (the cell's released number equals its set)
    valid: boolean;
    fresh: boolean;      -- the output has released no set since its reset
    report_valid: boolean;
    report: report_t;
  end;

  up_t: record
    echo: per_t;
    echook: boolean;
    zero: boolean;       -- the input applies zero after a fresh cell
    reserved: rate_t;
    report: report_t;
  end;

  down_ch_t: record
    count: depth_t;
    cell: array [slot_t] of down_t;
  end;

  up_ch_t: record
    count: depth_t;
    cell: array [slot_t] of up_t;
  end;

var
  -- Output
  o_up: boolean;
  o_per: per_t;         -- number of the held set, counted in sets
  o_age: age_t;
  o_sent: array [0..HIST-1] of array [in_t] of rate_t;  -- zero where the cell was invalid
  o_sentb: array [0..HIST-1] of array [in_t] of rate_t; -- bases of the same sets
  o_sentrel: array [0..HIST-1] of boolean;              -- kept only with more than two sets
  o_released: boolean;  -- the held set is released
  o_rate: array [in_t] of rate_t;       -- held set
  o_base: array [in_t] of rate_t;
  o_valid: array [in_t] of boolean;     -- held set valid to the input when first sent
  o_counted: array [in_t] of boolean;   -- held set counts the input at base
  o_report: array [in_t] of report_t;   -- report the held set was computed from
  o_held: held_t;                       -- periods the held set has been sent
  o_hi: array [in_t] of rate_t;
  o_bb: array [in_t] of rate_t;  -- highest base that the input may fall back to
  o_sil: array [in_t] of osil_t;
  o_sync: array [in_t] of boolean;
  o_fresh: boolean;
  o_restart: restart_t;
  o_zeroed: array [in_t] of boolean;
  o_reserved: array [in_t] of rate_t;   -- newest report
  o_heard: array [in_t] of report_t;

  -- Inputs
  i_app: array [in_t] of rate_t;
  i_base: array [in_t] of rate_t;
  i_new: array [in_t] of per_t;
  i_newok: array [in_t] of boolean;
  i_fall: array [in_t] of boolean;
  i_sil: array [in_t] of isil_t;
  i_zero: array [in_t] of boolean;
  i_mute: boolean;                      -- the reports of input 0 are lost
  i_level: array [in_t] of level_t;
  i_ack: array [in_t] of rate_t;        -- acknowledged reservation
  i_count: array [in_t] of count_t;     -- periods since the latest write, zero once acknowledged

  -- Cells in order, those behind the first late or waiting for credit
  down: array [in_t] of down_ch_t;
  up: array [in_t] of up_ch_t;

  -- From calm on, no cell is lost, no port is reset and no reservation changes, every cell is
  -- exactly LATE periods late, and a set must be released within WAIT periods
  calm: boolean;
  o_wait: wait_t;

-- Reservations of each input: a low one and a high one
function reservation(i: in_t; l: level_t): rate_t;
begin
  if l = 0 then return 1; else return 3; endif;
end;

function dist(a: per_t; b: per_t): dist_t;
begin
  return (a + NPER - b) % NPER;
end;

function maxrate(a: rate_t; b: rate_t): rate_t;
begin
  if a > b then return a; else return b; endif;
end;

function minrate(a: rate_t; b: rate_t): rate_t;
begin
  if a < b then return a; else return b; endif;
end;

-- Released flag of the kept set k sets before the held one
function kept_released(k: dist_t): boolean;
begin
  if k = 0 then return o_released; endif;
  return o_sentrel[(o_per + NPER - k) % NPER % HIST];
end;

-- Highest rate (or base) of input i in the echoed set e and every later released set
function echo_max(i: in_t; e: per_t; b: boolean): rate_t;
var
  m: rate_t;
  s: per_t;
begin
  if b then m := o_sentb[e % HIST][i]; else m := o_sent[e % HIST][i]; endif;
  for k: 1..HIST-1 do
    if dist(o_per, e) >= k & kept_released(dist(o_per, e) - k) then
      s := (e + k) % NPER;
      if b then
        m := maxrate(m, o_sentb[s % HIST][i]);
      else
        m := maxrate(m, o_sent[s % HIST][i]);
      endif;
    endif;
  endfor;
  return m;
end;

procedure down_pop(i: in_t);
begin
  for k: slot_t do
    if k + 1 < down[i].count then down[i].cell[k] := down[i].cell[k + 1]; endif;
  endfor;
  undefine down[i].cell[down[i].count - 1];
  down[i].count := down[i].count - 1;
end;

procedure up_pop(i: in_t);
begin
  for k: slot_t do
    if k + 1 < up[i].count then up[i].cell[k] := up[i].cell[k + 1]; endif;
  endfor;
  undefine up[i].cell[up[i].count - 1];
  up[i].count := up[i].count - 1;
end;

procedure down_push(i: in_t; c: down_t);
begin
  down[i].cell[down[i].count] := c;
  down[i].count := down[i].count + 1;
end;

procedure up_push(i: in_t; c: up_t);
begin
  up[i].cell[up[i].count] := c;
  up[i].count := up[i].count + 1;
end;

function older(a: report_t): report_t;
begin
  if a < WRAP - 1 then return a + 1; else return a; endif;
end;

-- The input's period counter advances: every report number of the input grows one period older
procedure age_reports(i: in_t);
begin
  if !isundefined(o_heard[i]) then o_heard[i] := older(o_heard[i]); endif;
  if !isundefined(o_report[i]) then o_report[i] := older(o_report[i]); endif;
  for k: slot_t do
    if k < down[i].count then
      if down[i].cell[k].report_valid then
        down[i].cell[k].report := older(down[i].cell[k].report);
      endif;
    endif;
    if k < up[i].count then
      up[i].cell[k].report := older(up[i].cell[k].report);
    endif;
  endfor;
end;

-- An input takes a cell from the output. A report number that has reached the wrap may pass the
-- age test or not.
procedure input_take(i: in_t; c: down_t; passes: boolean);
var acked: boolean;
begin
  i_sil[i] := 0;
  i_zero[i] := c.fresh;
  if c.fresh then
    i_app[i] := 0;
    i_base[i] := 0;
  endif;
  if !c.valid then
    i_fall[i] := true;
    i_app[i] := i_base[i];
    i_newok[i] := false;
    undefine i_new[i];
  else
    -- Acknowledge the reservations when the report was sent after the latest write
    if c.report_valid then
      if c.report < WRAP - 1 then
        acked := c.report < i_count[i] | i_count[i] = WRAP - 1;
      else
        acked := passes | i_count[i] = WRAP - 1;
      endif;
      if acked then
        i_ack[i] := reservation(i, i_level[i]);
        i_count[i] := 0;
      endif;
    endif;

    i_fall[i] := false;
    i_app[i] := minrate(i_app[i], c.rate);
    if !c.fresh then i_base[i] := minrate(i_base[i], minrate(c.rate, i_ack[i])); endif;
    i_new[i] := c.per;
    i_newok[i] := true;
    if c.released then
      i_app[i] := c.rate;
      i_base[i] := minrate(c.rate, i_ack[i]);
    endif;
  endif;
end;

-- The output takes a report of an input
procedure output_take(i: in_t; u: up_t);
var e: dist_t;
begin
  o_sil[i] := 0;
  o_reserved[i] := u.reserved;
  o_heard[i] := u.report;
  if u.zero & o_fresh then o_zeroed[i] := true; endif;
  if !u.echook then
    o_sync[i] := true;
  else
    e := dist(o_per, u.echo);
    if e < o_age then
      o_hi[i] := minrate(o_hi[i], echo_max(i, u.echo, false));
      o_bb[i] := minrate(o_bb[i], echo_max(i, u.echo, true));
    endif;
  endif;
end;

-- An input writes its other reservation. A lower one lowers the acknowledged reservation with
-- it, and the count restarts while a raise is not yet acknowledged.
procedure input_write(i: in_t);
begin
  i_level[i] := 1 - i_level[i];
  i_ack[i] := minrate(i_ack[i], reservation(i, i_level[i]));
  i_count[i] := 0;
end;

procedure output_reset();
begin
  -- Sets sent before the reset can still be in flight, so the kept sets start unknown
  o_per := 0;
  o_age := HIST;
  for k: 0..HIST-1 do
    for i: in_t do
      o_sent[k][i] := UNKNOWN;
      o_sentb[k][i] := UNKNOWN;
    endfor;
    undefine o_sentrel[k];
  endfor;
  o_released := false;
  o_held := 0;
  for i: in_t do
    o_rate[i] := 0;
    undefine o_base[i];
    o_valid[i] := false;
    o_counted[i] := false;
    undefine o_report[i];
  endfor;
  o_fresh := true;
  o_restart := 0;
  for i: in_t do
    o_hi[i] := UNKNOWN;
    o_bb[i] := 0;
    o_sil[i] := 0;
    o_sync[i] := false;
    o_zeroed[i] := false;
    o_reserved[i] := 0;
    undefine o_heard[i];
  endfor;
end;

startstate
begin
  calm := false;
  i_mute := false;
  o_wait := 0;
  o_up := true;
  output_reset();
  for i: in_t do
    i_app[i] := 0;
    i_base[i] := 0;
    undefine i_new[i];
    i_newok[i] := false;
    i_fall[i] := false;
    i_sil[i] := 0;
    i_zero[i] := false;
    i_level[i] := 0;
    i_ack[i] := reservation(i, 0);
    i_count[i] := 0;
    down[i].count := 0;
    undefine down[i].cell;
    up[i].count := 0;
    undefine up[i].cell;
  endfor;
end;

-- One period: an input can write its other reservation, the output computes a set from the newest
-- reports, holds or replaces the held set, applies the release rule and sends the held set, and
-- every input reports. The backlog is all at input busy, which takes the whole excess over the
-- reservations, or with busy = NIN equal at every input. It moves only once no cell is lost.
ruleset busy: 0..NIN; write: 0..NIN do
  rule "period"
    (busy = 1 | o_up & calm) &
    (write = NIN | !calm & !i_mute) &
    (forall i: in_t do down[i].count <= LATE & up[i].count <= LATE endforall) &
    (!i_mute | down[1].count = 0) & (calm | up[1].count = 0)
  ==>
  var
    c: down_t;
    u: up_t;
    rates: array [in_t] of rate_t;
    bases: array [in_t] of rate_t;
    counted: array [in_t] of boolean;
    valid: array [in_t] of boolean;
    left: sum_t;
    reserved: sum_t;
    shares: 0..NIN;
    ok: boolean;
    replace: boolean;
  begin
    if write < NIN then input_write(write); endif;

    if o_up then
      if o_fresh & o_restart < RESTART then o_restart := o_restart + 1; endif;

      -- Count silent periods
      for i: in_t do
        if o_sil[i] < COUNTED then o_sil[i] := o_sil[i] + 1; endif;
        if o_sil[i] = COUNTED then o_sync[i] := false; endif;
        counted[i] := o_sil[i] = COUNTED;
        valid[i] := o_sync[i] & o_sil[i] < FALL;

        -- Forget the newest report where the next set cannot use it before another report
        if !valid[i] then undefine o_heard[i]; endif;
        if counted[i] then undefine o_reserved[i]; endif;
      endfor;

      -- Take the highest bases of inputs counted at base out of the capacity
      left := CAP;
      reserved := 0;
      shares := 0;
      for i: in_t do
        if !counted[i] then shares := shares + 1; endif;
        if counted[i] then
          rates[i] := o_bb[i];
          bases[i] := o_bb[i];
          if left > o_bb[i] then left := left - o_bb[i]; else left := 0; endif;
        else
          reserved := reserved + o_reserved[i];
        endif;
      endfor;

      -- Allocate the rest by the reported reservations
      for i: in_t do
        if !counted[i] then
          if reserved > left then
            rates[i] := o_reserved[i] * left / reserved;
          elsif i = busy then
            rates[i] := o_reserved[i] + left - reserved;
          elsif busy = NIN then
            rates[i] := o_reserved[i] + (left - reserved) / shares;
          else
            rates[i] := o_reserved[i];
          endif;
          bases[i] := minrate(rates[i], o_reserved[i]);
        endif;
      endfor;

      -- Replace the held set before the first release, after its release, or when the new set
      -- counts other inputs at base or gives valid rates to an input that the held set does not
      replace := o_fresh | o_released;
      for i: in_t do
        if o_counted[i] != counted[i] then replace := true; endif;
        if !o_valid[i] & valid[i] then replace := true; endif;
      endfor;

      if replace then
        if HIST > 2 then
          o_sentrel[o_per % HIST] := o_released;
        endif;
        o_per := (o_per + 1) % NPER;
        if o_age < HIST then o_age := o_age + 1; endif;
        o_held := 0;
        for i: in_t do
          o_rate[i] := rates[i];
          o_counted[i] := counted[i];
          o_valid[i] := valid[i];
          if valid[i] | counted[i] then o_base[i] := bases[i]; else undefine o_base[i]; endif;
          if valid[i] then
            o_report[i] := o_heard[i];
            o_sent[o_per % HIST][i] := rates[i];
            o_sentb[o_per % HIST][i] := bases[i];
          else
            undefine o_report[i];
            if o_sent[o_per % HIST][i] != UNKNOWN then
              -- A set from before a reset stays unknown until a valid set takes its place,
              -- because an echo of an invalid set names that older set
              o_sent[o_per % HIST][i] := 0;
              o_sentb[o_per % HIST][i] := 0;
            endif;
          endif;
        endfor;
      endif;

      -- Release: the first set after a reset once every input applies zero, or after RESTART
      -- periods, and every later set by the highest rates
      if o_fresh then
        ok := o_restart = RESTART | forall i: in_t do o_zeroed[i] endforall;
        if ok then
          o_fresh := false;
          o_restart := 0;
          for i: in_t do
            o_zeroed[i] := false;
            o_hi[i] := o_rate[i];
            if o_valid[i] | o_counted[i] then o_bb[i] := maxrate(o_bb[i], o_base[i]); endif;
          endfor;
        endif;
      else
        ok := true;
        for i: in_t do
          if !o_counted[i] & o_hi[i] > o_rate[i] then ok := false; endif;
        endfor;
        if ok then
          -- Raise the highest rates and bases only with the release
          for i: in_t do
            if o_counted[i] then
              o_hi[i] := o_base[i];
            elsif o_valid[i] then
              o_hi[i] := maxrate(o_hi[i], o_rate[i]);
              o_bb[i] := maxrate(o_bb[i], o_base[i]);
            endif;
          endfor;
        endif;
      endif;
      o_released := ok;
      if calm & !ok & o_wait < WAIT then o_wait := o_wait + 1; endif;
      if ok then o_wait := 0; endif;

      -- Send the held set
      for i: in_t do
        -- An input takes nothing but the flag from an invalid cell
        c.valid := o_valid[i] & o_sync[i] & o_sil[i] < FALL;
        c.fresh := o_fresh;
        if c.valid then
          c.per := o_per;
          c.rate := o_rate[i];
          c.released := o_released;
          c.report_valid := o_held < REPORT;
        else
          undefine c.per;
          undefine c.rate;
          undefine c.released;
          c.report_valid := false;
        endif;
        if c.report_valid then c.report := o_report[i]; else undefine c.report; endif;
        if i = 0 & !calm then
          -- The cells to input 0 are never late, so its report numbers stay within the wrap
          if c.report_valid then
            assert c.report < WRAP - 1 "a report number of input 0 passed the wrap";
          endif;
          input_take(0, c, false);
        else
          down_push(i, c);
        endif;
      endfor;
      if o_held < REPORT then o_held := o_held + 1; endif;
      if o_held = REPORT then
        for i: in_t do undefine o_report[i]; endfor;
      endif;
    endif;

    for i: in_t do
      -- Count silent periods
      if i_sil[i] < ZERO then i_sil[i] := i_sil[i] + 1; endif;
      if i_sil[i] = FALL & !i_fall[i] then
        i_fall[i] := true;
        i_app[i] := i_base[i];
        i_newok[i] := false;
        undefine i_new[i];
      endif;
      if i_sil[i] = ZERO then
        i_app[i] := 0;
        i_base[i] := 0;
      endif;

      -- Count periods since the latest write
      if i_ack[i] = reservation(i, i_level[i]) then
        i_count[i] := 0;
      elsif i_count[i] < WRAP - 1 then
        i_count[i] := i_count[i] + 1;
      endif;
      age_reports(i);

      -- Report
      if o_up then
        u.echook := i_newok[i] & !i_fall[i];
        u.zero := i_zero[i];
        if u.echook then u.echo := i_new[i]; else undefine u.echo; endif;
        u.reserved := reservation(i, i_level[i]);
        u.report := 0;
        if i = 0 & !calm then
          if !i_mute then output_take(0, u); endif;
        else
          up_push(i, u);
        endif;
      endif;
    endfor;
  end;
endruleset;

-- An input takes the oldest cell from the output. The cells of input 0 go through the fabric
-- only once no cell is lost, and every cell then crosses in exactly LATE periods.
ruleset i: in_t; passes: boolean do
  rule "input receives"
    down[i].count > 0 & (!calm | down[i].count = LATE + 1) &
    (!passes | down[i].cell[0].valid & down[i].cell[0].report_valid &
              down[i].cell[0].report = WRAP - 1)
  ==>
  var c: down_t;
  begin
    c := down[i].cell[0];
    down_pop(i);
    input_take(i, c, passes);
  end;
endruleset;

-- The output takes the oldest report of an input
ruleset i: in_t do
  rule "output receives"
    up[i].count > 0 & (!calm | up[i].count = LATE + 1)
  ==>
  var u: up_t;
  begin
    u := up[i].cell[0];
    up_pop(i);
    output_take(i, u);
  end;
endruleset;

-- Cells of input 1 are lost in the fabric
rule "cell to input lost"
  !calm & down[1].count > 0
==>
begin
  down_pop(1);
end;

rule "report lost"
  !calm & up[1].count > 0
==>
begin
  up_pop(1);
end;

-- Every report of input 0 is lost from now on, until cells flow
rule "input 0 falls silent"
  !calm & !i_mute
==>
begin
  i_mute := true;
end;

-- Reports in flight are lost with the output's reset, and its cells in flight are not
rule "output goes down"
  !calm & !i_mute & o_up
==>
begin
  o_up := false;
  output_reset();
  for i: in_t do
    up[i].count := 0;
    undefine up[i].cell;
  endfor;
end;

-- Initialization keeps a reset port silent for longer than a cell's flight, so the output
-- returns only once its cells from before the reset have landed or been lost
rule "output returns"
  !o_up & down[1].count = 0
==>
begin
  o_up := true;
end;

invariant "applied rates never sum past capacity"
  i_app[0] + i_app[1] <= CAP;

invariant "a released set never sums past capacity"
  o_up & o_released -> o_rate[0] + o_rate[1] <= CAP;

invariant "the highest rates never sum past capacity"
  o_up & !o_fresh -> o_hi[0] + o_hi[1] <= CAP;

invariant "the highest rate covers the rate that an input applies"
  forall i: in_t do o_up & !o_fresh -> i_app[i] <= o_hi[i] endforall;

invariant "the highest base covers the base of every input"
  forall i: in_t do o_up & !o_fresh -> i_base[i] <= o_bb[i] endforall;

invariant "an input in fallback applies its base rate"
  forall i: in_t do i_fall[i] -> i_app[i] = i_base[i] endforall;

invariant "an input that applies zero after a fresh cell holds no base"
  forall i: in_t do i_zero[i] -> i_app[i] = 0 & i_base[i] = 0 endforall;

rule "cells flow"
  !calm & !i_mute & o_up & down[1].count = 0 & up[1].count = 0
==>
begin
  calm := true;
end;

invariant "once no cell is lost, a set is released within WAIT periods"
  o_wait < WAIT;
