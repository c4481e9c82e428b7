-- The csw_private read-modify-write pipeline and the csw_bins accumulate
-- pipeline, cycle by cycle, at 2 lanes, one private word (bins 0 and 1,
-- one per bank) and 2 bin sets.
--
-- Stages as in the RTL: an op is issued and reads the RAM at cycle 0, the
-- read data arrives at stage 2, where forwarding and the add happen, stage 3
-- writes the RAM (a pixel lane its own half, a word flush both halves) and
-- stage 3 hands the beat to the banks (the RTL does it at stage 5, after
-- the adder tree, which adds nothing to the protocol). A bank reads at
-- issue, adds at its stage 2 with forwarding from stages 3 to 5 and writes
-- at stage 3.
--
-- Left out: output backpressure (the output FIFO and its credits; acc_ready
-- is always high here), the direct path, side lanes, more than one word
-- (so the dirty vector is one bit and a snapshot is that bit), the adder
-- tree stages (the word-flush sum is formed at stage 2 and leaves at stage
-- 3), bank queues and replay (two bins in two banks never collide), the
-- 48-bit clamp and more than MAX_OPS pixel beats per job. Weights are +1
-- only, because negative weights took the state space past five minutes.
-- The threshold is 2 instead of 2^22, so a private bin holds 0 or 1 between
-- ops.
--
-- The clock rule is always enabled, so the search finds no deadlock by
-- itself. Progress is checked by a bound on the cycles a marker waits.

const
  LANES: 2;
  THRESHOLD: 2;
  MAX_OPS: 2;
  DEPTH: 5;                  -- issue to the last forwarding stage
  WRITE_STAGE: 3;
  OUT_STAGE: 3;              -- the RTL adds two tree stages before its output
  MARKER_BOUND: 12;          -- cycles from marker arrival to marker issue

type
  lane_t: 0..LANES-1;
  half_t: 0..1;              -- bin within the word, also the bank
  set_t: 0..1;
  stage_t: 1..DEPTH;
  value_t: -8..8;
  kind_t: enum { NONE, PIXEL, FLUSH, MARKER };

  lane_op_t: record
    valid: boolean;
    half: half_t;
    weight: -1..1;
    value: value_t;          -- value written at the write stage
    flushed: value_t;        -- threshold flush sent, 0 if none
  end;

  op_t: record
    kind: kind_t;
    set: set_t;
    lane: array [lane_t] of lane_op_t;
    read: array [lane_t] of array [half_t] of value_t;
    sum: array [half_t] of value_t;   -- word flush sums over the lanes
  end;

  bank_op_t: record
    kind: kind_t;            -- NONE, PIXEL (an update) or MARKER
    set: set_t;
    weight: value_t;
    read: value_t;
    value: value_t;
  end;

var
  ram: array [lane_t] of array [half_t] of value_t;
  pipe: array [stage_t] of op_t;
  dirty: boolean;
  sweep_pending: boolean;
  end_started: boolean;
  end_pending: boolean;
  marker_wait: 0..MARKER_BOUND;
  job_set: set_t;
  job_ops: 0..MAX_OPS;

  shared: array [set_t] of array [half_t] of value_t;
  bank: array [half_t] of array [stage_t] of bank_op_t;
  set_pending: array [set_t] of boolean;
  bank_retired: array [set_t] of array [half_t] of boolean;

  total: array [set_t] of array [half_t] of value_t;
  ghost: array [set_t] of array [lane_t] of array [half_t] of value_t;

procedure clear_op(var op: op_t);
begin
  undefine op;
  op.kind := NONE;
end;

procedure clear_bank_op(var op: bank_op_t);
begin
  undefine op;
  op.kind := NONE;
end;

-- PRIVATE FORWARDING: youngest write in flight to this lane and half
function private_forward(l: lane_t; h: half_t; raw: value_t): value_t;
begin
  for s := WRITE_STAGE to DEPTH do
    if pipe[s].kind = FLUSH then
      return 0;
    elsif pipe[s].kind = PIXEL then
      if pipe[s].lane[l].valid & pipe[s].lane[l].half = h then
        return pipe[s].lane[l].value;
      end;
    end;
  end;
  return raw;
end;

-- BANK FORWARDING
function bank_forward(b: half_t; set: set_t; raw: value_t): value_t;
begin
  for s := WRITE_STAGE to DEPTH do
    if bank[b][s].kind = PIXEL & bank[b][s].set = set then
      return bank[b][s].value;
    end;
  end;
  return raw;
end;

function crosses(v: value_t): boolean;
begin
  return v >= THRESHOLD | v <= -THRESHOLD;
end;

startstate
begin
  for l: lane_t do
    for h: half_t do
      ram[l][h] := 0;
    end;
  end;
  for s: stage_t do
    clear_op(pipe[s]);
  end;
  dirty := false;
  sweep_pending := false;
  end_started := false;
  end_pending := false;
  marker_wait := 0;
  job_set := 0;
  job_ops := 0;
  for st: set_t do
    for h: half_t do
      shared[st][h] := 0;
      total[st][h] := 0;
      bank_retired[st][h] := false;
      for l: lane_t do
        ghost[st][l][h] := 0;
      end;
    end;
    set_pending[st] := false;
  end;
  for h: half_t do
    for s: stage_t do
      clear_bank_op(bank[h][s]);
    end;
  end;
end;

-- ONE CLOCK CYCLE
-- beat 0 is idle, 9 is a marker, otherwise a pixel beat with lane codes
-- beat / 3 and beat mod 3: 0 off, 1 half 0, 2 half 1, each with weight +1.
ruleset beat: 0..9; sweep_tick: boolean do
  rule "cycle"
    -- skip choices that give the same successor as another
    (!sweep_tick | (dirty & !sweep_pending & !end_started)) &
    (beat = 0 | (marker_wait = 0 & !set_pending[job_set] &
                 !end_started & (beat = 9 | job_ops < MAX_OPS)))
  ==>
  var issue: op_t;
      next_write: op_t;
      bank_issue: array [half_t] of bank_op_t;
      bank_next: array [half_t] of bank_op_t;
      base: value_t;
      code: 0..2;
      code0: 0..2;
      code1: 0..2;
      choice: 0..2;
      input: 0..2;
      out: op_t;
      dirty_now: boolean;
      merged: value_t;
      any: boolean;
  begin
    choice := (beat = 0) ? 1 : ((beat = 9) ? 2 : 0);
    code0 := (beat < 9) ? beat / 3 : 0;
    code1 := (beat < 9) ? beat % 3 : 0;

    -- UPSTREAM HOLDS A MARKER ONCE OFFERED
    input := (marker_wait > 0) ? 2 : choice;
    if set_pending[job_set] then
      input := 1;
    end;
    dirty_now := dirty;

    -- ISSUE
    clear_op(issue);
    if end_started then
      if end_pending then
        issue.kind := FLUSH;
        end_pending := false;
        dirty := false;
      else
        issue.kind := MARKER;
        end_started := false;
        marker_wait := 0;
        set_pending[job_set] := true;
      end;
    elsif input = 2 then
      -- a running sweep pass is dropped
      end_started := true;
      end_pending := dirty;
      sweep_pending := false;
      marker_wait := 1;
    elsif sweep_pending then
      -- the sweep takes the slot and the beat waits
      issue.kind := FLUSH;
      sweep_pending := false;
      dirty := false;
    elsif input = 0 & job_ops < MAX_OPS then
      issue.kind := PIXEL;
      job_ops := job_ops + 1;
      for l: lane_t do
        code := (l = 0) ? code0 : code1;
        issue.lane[l].valid := code != 0;
        if code != 0 then
          issue.lane[l].half := code - 1;
          issue.lane[l].weight := 1;
          total[job_set][issue.lane[l].half] := total[job_set][issue.lane[l].half] + issue.lane[l].weight;
          ghost[job_set][l][issue.lane[l].half] := ghost[job_set][l][issue.lane[l].half] + issue.lane[l].weight;
          dirty := true;
        end;
      end;
    end;
    if issue.kind != NONE then
      issue.set := job_set;
      -- only the halves that stage 2 uses, to keep idle fields undefined
      if issue.kind = FLUSH then
        for l: lane_t do
          for h: half_t do
            issue.read[l][h] := ram[l][h];
          end;
        end;
      elsif issue.kind = PIXEL then
        for l: lane_t do
          if issue.lane[l].valid then
            issue.read[l][issue.lane[l].half] := ram[l][issue.lane[l].half];
          end;
        end;
      end;
    end;
    if marker_wait > 0 & !(issue.kind = MARKER) then
      assert marker_wait < MARKER_BOUND "marker held past its bound";
      marker_wait := marker_wait + 1;
    end;
    if issue.kind = MARKER then
      job_set := 1 - job_set;
      job_ops := 0;
    end;

    -- SWEEP TIMER: any period, so a pass may start on any cycle
    if sweep_tick & !end_started & !sweep_pending then
      sweep_pending := dirty_now;
    end;

    -- STAGE 2: FORWARD AND ADD
    next_write := pipe[2];
    if pipe[2].kind = PIXEL then
      for l: lane_t do
        if pipe[2].lane[l].valid then
          base := private_forward(l, pipe[2].lane[l].half, pipe[2].read[l][pipe[2].lane[l].half]);
          next_write.lane[l].value := base + pipe[2].lane[l].weight;
          next_write.lane[l].flushed := 0;
          if crosses(next_write.lane[l].value) then
            next_write.lane[l].flushed := next_write.lane[l].value;
            next_write.lane[l].value := 0;
            ghost[pipe[2].set][l][pipe[2].lane[l].half] :=
              ghost[pipe[2].set][l][pipe[2].lane[l].half] - next_write.lane[l].flushed;
          end;
          undefine next_write.lane[l].weight;
        end;
      end;
      undefine next_write.read;
    elsif pipe[2].kind = FLUSH then
      for h: half_t do
        next_write.sum[h] := 0;
        for l: lane_t do
          base := private_forward(l, h, pipe[2].read[l][h]);
          next_write.sum[h] := next_write.sum[h] + base;
          ghost[pipe[2].set][l][h] := ghost[pipe[2].set][l][h] - base;
        end;
      end;
      undefine next_write.read;
    end;

    -- BANK STAGE 2: FORWARD AND ADD
    for b: half_t do
      bank_next[b] := bank[b][2];
      if bank[b][2].kind = PIXEL then
        bank_next[b].value := bank_forward(b, bank[b][2].set, bank[b][2].read) + bank[b][2].weight;
        undefine bank_next[b].read;
        undefine bank_next[b].weight;
      end;
    end;

    -- BANK ISSUE FROM THE PRIVATE OUTPUT
    out := pipe[OUT_STAGE];
    for b: half_t do
      clear_bank_op(bank_issue[b]);
      if out.kind = MARKER then
        bank_issue[b].kind := MARKER;
        bank_issue[b].set := out.set;
      elsif out.kind = PIXEL | out.kind = FLUSH then
        -- merge the lanes of this bin
        merged := 0;
        any := false;
        if out.kind = FLUSH then
          merged := out.sum[b];
          any := true;
        else
          for l: lane_t do
            if out.lane[l].valid & out.lane[l].half = b & out.lane[l].flushed != 0 then
              merged := merged + out.lane[l].flushed;
              any := true;
            end;
          end;
        end;
        if any & merged != 0 then
          bank_issue[b].kind := PIXEL;
          bank_issue[b].set := out.set;
          bank_issue[b].weight := merged;
          bank_issue[b].read := shared[out.set][b];
          if bank_retired[out.set][b] then
            error "update after its set's marker in a bank";
          end;
        end;
      end;
    end;
    if out.kind = MARKER then
      for l: lane_t do
        for h: half_t do
          if ghost[out.set][l][h] != 0 then
            error "marker left with a job's private value lost or counted twice";
          end;
        end;
      end;
    end;

    -- BANK WRITE AND RETIREMENT
    for b: half_t do
      if bank[b][WRITE_STAGE].kind = PIXEL then
        shared[bank[b][WRITE_STAGE].set][b] := bank[b][WRITE_STAGE].value;
      elsif bank[b][WRITE_STAGE].kind = MARKER then
        if shared[bank[b][WRITE_STAGE].set][b] != total[bank[b][WRITE_STAGE].set][b] then
          error "bank retired a marker with a wrong sum";
        end;
        bank_retired[bank[b][WRITE_STAGE].set][b] := true;
      end;
    end;
    -- READOUT AND RELEASE, one step once both banks retired the marker
    for st: set_t do
      if bank_retired[st][0] & bank_retired[st][1] then
        for h: half_t do
          shared[st][h] := 0;
          total[st][h] := 0;
          bank_retired[st][h] := false;
        end;
        set_pending[st] := false;
      end;
    end;

    -- PRIVATE WRITE: a pixel lane writes its own half, a flush both
    if pipe[WRITE_STAGE].kind = PIXEL then
      for l: lane_t do
        if pipe[WRITE_STAGE].lane[l].valid then
          assert !crosses(pipe[WRITE_STAGE].lane[l].value) "private value out of range";
          ram[l][pipe[WRITE_STAGE].lane[l].half] := pipe[WRITE_STAGE].lane[l].value;
        end;
      end;
    elsif pipe[WRITE_STAGE].kind = FLUSH then
      for l: lane_t do
        for h: half_t do
          ram[l][h] := 0;
        end;
      end;
    end;

    -- SHIFT: past the output only the forwarding fields are kept
    for s := DEPTH to 4 by -1 do
      pipe[s] := pipe[s-1];
    end;
    if pipe[4].kind = MARKER then
      clear_op(pipe[4]);
    end;
    if pipe[4].kind != NONE then
      undefine pipe[4].set;
      undefine pipe[4].sum;
      for l: lane_t do
        undefine pipe[4].lane[l].flushed;
        undefine pipe[4].lane[l].weight;
      end;
    end;
    pipe[3] := next_write;
    pipe[2] := pipe[1];
    pipe[1] := issue;
    for b: half_t do
      for s := DEPTH to 4 by -1 do
        bank[b][s] := bank[b][s-1];
      end;
      if bank[b][4].kind = MARKER then
        clear_bank_op(bank[b][4]);
      end;
      bank[b][3] := bank_next[b];
      bank[b][2] := bank[b][1];
      bank[b][1] := bank_issue[b];
    end;
  end;
end;

-- A WORD WITH NO DIRTY MARK, NO PIXEL OP IN FLIGHT AND NO FLUSH BEFORE ITS
-- WRITE STAGE HOLDS ZEROS
invariant "clean word is zero"
  (!dirty & !end_pending & !sweep_pending &
   forall s: stage_t do pipe[s].kind != PIXEL end &
   pipe[1].kind != FLUSH & pipe[2].kind != FLUSH)
  -> forall l: lane_t do forall h: half_t do private_forward(l, h, ram[l][h]) = 0 end end;
