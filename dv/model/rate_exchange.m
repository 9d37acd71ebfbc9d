-- Fabric rate exchange between two inputs and one output

const
  NIN: 2;
  CAP: 4;        -- output capacity
  UNKNOWN: 4;    -- bound on an input that the output knows nothing about
  NPER: 4;       -- set numbers wrap here (256 in the design)
  HIST: 2;       -- sets the output keeps for the release rule (four)
  HOLD: 2;       -- periods a held set waits for its release (four)
  FALL: 2;       -- silent periods before fallback (four in the design)
  COUNTED: 4;    -- silent periods before the output counts an input at base (eight)
  ZERO: 3;       -- silent periods before an input applies zero (16)
  RESTART: 3;    -- periods after its reset before an output releases without every zero (16)
  WAIT: 4;       -- bound on periods without a release once cells are no longer lost

type
  in_t: 0..NIN-1;
  rate_t: 0..CAP;
  per_t: 0..NPER-1;
  age_t: 0..HIST;
  dist_t: 0..NPER-1;
  osil_t: 0..COUNTED;
  isil_t: 0..ZERO;
  restart_t: 0..RESTART;
  hold_t: 0..HOLD;
  wait_t: 0..WAIT;
  slot_t: 0..1;
  count_t: 0..2;

  down_t: record
    per: per_t;
    rate: rate_t;
    base: rate_t;
    released: boolean;   -- the set is released (the cell's released number equals its set)
    valid: boolean;
    fresh: boolean;      -- the output has released no set since its reset
  end;

  up_t: record
    echo: per_t;
    echook: boolean;
    zero: boolean;       -- the input applies zero after a fresh cell
  end;

  down_ch_t: record
    count: count_t;
    cell: array [slot_t] of down_t;
  end;

  up_ch_t: record
    count: count_t;
    cell: array [slot_t] of up_t;
  end;

var
  -- Output
  o_up: boolean;
  o_per: per_t;         -- number of the held set, counted in sets
  o_age: age_t;
  o_sent: array [0..HIST-1] of array [in_t] of rate_t;  -- zero where the cell was invalid
  o_sentb: array [0..HIST-1] of array [in_t] of rate_t; -- bases of the same sets
  o_released: boolean;  -- the held set is released
  o_rate: array [in_t] of rate_t;       -- held set
  o_base: array [in_t] of rate_t;
  o_valid: array [in_t] of boolean;     -- held set valid to the input when first sent
  o_counted: array [in_t] of boolean;   -- held set counts the input at base
  o_held: hold_t;                       -- periods the held set has been sent
  o_hi: array [in_t] of rate_t;
  o_bb: array [in_t] of rate_t;  -- highest base that the input may fall back to
  o_sil: array [in_t] of osil_t;
  o_sync: array [in_t] of boolean;
  o_fresh: boolean;
  o_restart: restart_t;
  o_zeroed: array [in_t] of boolean;

  -- Inputs
  i_up: array [in_t] of boolean;
  i_app: array [in_t] of rate_t;
  i_base: array [in_t] of rate_t;
  i_new: array [in_t] of per_t;
  i_newok: array [in_t] of boolean;
  i_fall: array [in_t] of boolean;
  i_sil: array [in_t] of isil_t;
  i_zero: array [in_t] of boolean;

  -- Channels, in order, the second cell still waiting for credit at its sender
  down: array [in_t] of down_ch_t;
  up: array [in_t] of up_ch_t;

  -- From calm on, no cell is lost or late and no port is reset, and a set must be released
  -- within WAIT periods
  calm: boolean;
  o_wait: wait_t;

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

-- Highest rate of input i over the kept sets from e to the newest
function hist_max(i: in_t; e: per_t): rate_t;
var m: rate_t;
begin
  m := 0;
  for k: 0..HIST-1 do
    if dist(o_per, e) >= k then
      m := maxrate(m, o_sent[(e + k) % NPER % HIST][i]);
    endif;
  endfor;
  return m;
end;

-- Highest base of input i over the kept sets from e to the newest
function histb_max(i: in_t; e: per_t): rate_t;
var m: rate_t;
begin
  m := 0;
  for k: 0..HIST-1 do
    if dist(o_per, e) >= k then
      m := maxrate(m, o_sentb[(e + k) % NPER % HIST][i]);
    endif;
  endfor;
  return m;
end;

procedure down_pop(i: in_t);
begin
  if down[i].count = 2 then
    down[i].cell[0] := down[i].cell[1];
  endif;
  undefine down[i].cell[down[i].count - 1];
  down[i].count := down[i].count - 1;
end;

procedure up_pop(i: in_t);
begin
  if up[i].count = 2 then
    up[i].cell[0] := up[i].cell[1];
  endif;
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

-- An input takes a cell from the output
procedure input_take(i: in_t; c: down_t);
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
    i_fall[i] := false;
    i_app[i] := minrate(i_app[i], c.rate);
    if !c.fresh then i_base[i] := minrate(i_base[i], c.base); endif;
    i_new[i] := c.per;
    i_newok[i] := true;
    if c.released then
      i_app[i] := c.rate;
      i_base[i] := c.base;
    endif;
  endif;
end;

-- The output takes a report of an input
procedure output_take(i: in_t; u: up_t);
begin
  o_sil[i] := 0;
  if u.zero & o_fresh then o_zeroed[i] := true; endif;
  if !u.echook then
    -- Sets sent after the report can still reach the input, and an input in fallback holds a
    -- base that the output has not seen echoed
    o_hi[i] := o_bb[i];
    for k: 0..HIST-1 do
      if k < o_age then
        o_hi[i] := maxrate(o_hi[i], o_sent[(o_per + NPER - k) % NPER % HIST][i]);
        o_bb[i] := maxrate(o_bb[i], o_sentb[(o_per + NPER - k) % NPER % HIST][i]);
      endif;
    endfor;
    o_sync[i] := true;
  elsif o_sync[i] & dist(o_per, u.echo) < o_age then
    o_hi[i] := hist_max(i, u.echo);
    o_bb[i] := histb_max(i, u.echo);
  endif;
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
  endfor;
  o_released := false;
  o_held := 0;
  for i: in_t do
    o_rate[i] := 0;
    o_base[i] := 0;
    o_valid[i] := false;
    o_counted[i] := false;
  endfor;
  o_fresh := true;
  o_restart := 0;
  for i: in_t do
    o_hi[i] := UNKNOWN;
    o_bb[i] := 0;
    o_sil[i] := 0;
    o_sync[i] := false;
    o_zeroed[i] := false;
  endfor;
end;

procedure input_reset(i: in_t);
begin
  i_app[i] := 0;
  i_base[i] := 0;
  undefine i_new[i];
  i_newok[i] := false;
  i_fall[i] := false;
  i_sil[i] := 0;
  i_zero[i] := false;
end;

startstate
begin
  calm := false;
  o_wait := 0;
  o_up := true;
  output_reset();
  for i: in_t do
    i_up[i] := true;
    input_reset(i);
    down[i].count := 0;
    undefine down[i].cell;
    up[i].count := 0;
    undefine up[i].cell;
  endfor;
end;

-- One period: the output computes one of two sets, sends the held set, and every input reports.
-- Set 0 is oversubscribed, so its bases are its rates. In set 1 input 0 reserves 1 and input 1
-- reserves 2, so that an input that falls back to its base from set 1 and is then counted at it
-- overlaps the rate that set 0 gives the other input unless that base is taken out of the
-- capacity.
ruleset set: 0..1 do
  rule "period"
    (set = 0 | o_up) &
    down[1].count < 2 & up[1].count < 2 &
    (!calm | down[1].count = 0 & up[1].count = 0)
  ==>
  var
    c: down_t;
    u: up_t;
    rates: array [in_t] of rate_t;
    bases: array [in_t] of rate_t;
    ok: boolean;
    held_ok: boolean;
    replace: boolean;
  begin
    switch set
      case 0: rates[0] := 3; rates[1] := 1; bases[0] := 3; bases[1] := 1;
      else rates[0] := 2; rates[1] := 2; bases[0] := 1; bases[1] := 2;
    endswitch;

    if o_up then
      if o_fresh & o_restart < RESTART then o_restart := o_restart + 1; endif;

      -- Count silent periods
      for i: in_t do
        if o_sil[i] < COUNTED then o_sil[i] := o_sil[i] + 1; endif;
        if o_sil[i] = COUNTED then
          o_hi[i] := o_bb[i];
          o_sync[i] := false;
        endif;
      endfor;

      -- New set: an input counted at base keeps the highest base it may hold, which is taken out
      -- of the capacity before the others are allocated
      for i: in_t do
        if o_sil[i] = COUNTED then
          rates[i] := o_bb[i];
          bases[i] := o_bb[i];
          for j: in_t do
            if j != i then
              rates[j] := minrate(rates[j], CAP - o_bb[i]);
              bases[j] := minrate(bases[j], rates[j]);
            endif;
          endfor;
        endif;
      endfor;
      -- A computed set replaces the held one before the first release, after the held set's
      -- release, when it counts other inputs at base or gives valid rates to an input that the
      -- held set does not, or when the held set has waited HOLD periods and is not released now
      held_ok := !o_fresh & !o_released;
      for i: in_t do
        if !o_counted[i] & o_hi[i] > o_rate[i] then held_ok := false; endif;
      endfor;
      replace := o_fresh | o_released | (o_held >= HOLD & !held_ok);
      for i: in_t do
        if o_counted[i] != (o_sil[i] = COUNTED) then replace := true; endif;
        if !o_valid[i] & o_sync[i] & o_sil[i] < FALL then replace := true; endif;
      endfor;

      if replace then
        o_per := (o_per + 1) % NPER;
        if o_age < HIST then o_age := o_age + 1; endif;
        o_held := 0;
        for i: in_t do
          o_hi[i] := maxrate(o_hi[i], rates[i]);
          if o_sync[i] & o_sil[i] < FALL then o_bb[i] := maxrate(o_bb[i], bases[i]); endif;
          o_rate[i] := rates[i];
          o_base[i] := bases[i];
          o_counted[i] := o_sil[i] = COUNTED;
          o_valid[i] := o_sync[i] & o_sil[i] < FALL;
          if o_valid[i] then
            o_sent[o_per % HIST][i] := rates[i];
            o_sentb[o_per % HIST][i] := bases[i];
          elsif o_sent[o_per % HIST][i] != UNKNOWN then
            -- A set from before a reset stays unknown until a valid set takes its place, because
            -- an echo of an invalid set names that older set
            o_sent[o_per % HIST][i] := 0;
            o_sentb[o_per % HIST][i] := 0;
          endif;
        endfor;
      endif;
      if o_held < HOLD then o_held := o_held + 1; endif;

      -- Release: the first set after a reset once every input applies zero, or after RESTART
      -- periods, and every later set by the highest rates
      if o_fresh then
        ok := o_restart = RESTART | forall i: in_t do o_zeroed[i] endforall;
        if ok then
          o_fresh := false;
          for i: in_t do
            o_hi[i] := rates[i];
          endfor;
        endif;
      elsif replace then
        ok := true;
        for i: in_t do
          if !o_counted[i] & o_hi[i] > o_rate[i] then ok := false; endif;
        endfor;
      else
        ok := held_ok;
      endif;
      if ok then o_released := true; elsif replace then o_released := false; endif;
      if calm & !ok & o_wait < WAIT then o_wait := o_wait + 1; endif;
      if ok then o_wait := 0; endif;

      -- Send the held set
      for i: in_t do
        if i_up[i] then
          -- An input takes nothing but the flag from an invalid cell
          c.valid := o_valid[i] & o_sync[i] & o_sil[i] < FALL;
          c.fresh := o_fresh;
          if c.valid then
            c.per := o_per;
            c.rate := o_rate[i];
            c.base := o_base[i];
            c.released := o_released;
          else
            undefine c.per;
            undefine c.rate;
            undefine c.base;
            undefine c.released;
          endif;
          if i = 0 then
            input_take(0, c);
          else
            down_push(i, c);
          endif;
        endif;
      endfor;
    endif;

    for i: in_t do
      if i_up[i] then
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

        -- Report
        if o_up then
          u.echook := i_newok[i] & !i_fall[i];
          u.zero := i_zero[i];
          if u.echook then u.echo := i_new[i]; else undefine u.echo; endif;
          if i = 0 then
            output_take(0, u);
          else
            up_push(i, u);
          endif;
        endif;
      endif;
    endfor;
  end;
endruleset;

-- Input 1 takes the oldest cell from the output
rule "input receives"
  down[1].count > 0
==>
var c: down_t;
begin
  c := down[1].cell[0];
  down_pop(1);
  input_take(1, c);
end;

-- The output takes the oldest report of input 1
rule "output receives"
  up[1].count > 0
==>
var u: up_t;
begin
  u := up[1].cell[0];
  up_pop(1);
  output_take(1, u);
end;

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

-- Input 1 is reset and later returns, input 0 stays up
ruleset i: in_t do
  rule "input goes down"
    !calm & i = 1 & i_up[i]
  ==>
  begin
    i_up[i] := false;
    input_reset(i);
    down[i].count := 0;
    undefine down[i].cell;
  end;

  rule "input returns"
    !i_up[i]
  ==>
  begin
    i_up[i] := true;
  end;
endruleset;

-- Reports in flight are lost with the output's reset, and its cells in flight are not
rule "output goes down"
  !calm & o_up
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

invariant "an input in fallback applies its base rate"
  forall i: in_t do i_fall[i] -> i_app[i] = i_base[i] endforall;

invariant "an input counted at base is released without its echo"
  forall i: in_t do o_up & o_sil[i] = COUNTED -> o_hi[i] <= o_bb[i] endforall;

invariant "once the output has released a set, it bounds the base of every input"
  forall i: in_t do o_up & !o_fresh & i_up[i] -> i_base[i] <= o_bb[i] endforall;

invariant "an input that applies zero after a fresh cell holds no base"
  forall i: in_t do i_zero[i] -> i_app[i] = 0 & i_base[i] = 0 endforall;

rule "cells flow"
  !calm & o_up & i_up[1]
==>
begin
  calm := true;
end;

invariant "once cells flow, a set is released within WAIT periods"
  o_wait < WAIT;
