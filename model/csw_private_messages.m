-- Messages between csw_private, csw_conflict and csw_bins, at 2 lanes,
-- one private word (bins 0 and 1, one per bank) and 2 bin sets.
--
-- Left out: the read-modify-write pipelines (see the pipeline model), the
-- direct path, side bins, weights other than +1 and -1, the 48-bit clamp,
-- readout timing (a drained set is read and released in one step) and more
-- than MAX_OPS pixel beats per job. A pixel update is applied to its private
-- bin in one step, so this model checks the message protocol only.

const
  LANES: 2;
  BINS: 2;                   -- one word, bin b goes to bank b
  SETS: 2;
  THRESHOLD: 2;              -- flush when the magnitude reaches this
  MAX_OPS: 3;                -- pixel updates per job
  CHANNEL_DEPTH: 2;          -- csw_private to csw_conflict
  QUEUE_DEPTH: 2;            -- per bank queue in csw_conflict

type
  lane_t: 0..LANES-1;
  bin_t: 0..BINS-1;
  set_t: 0..SETS-1;
  value_t: -8..8;
  kind_t: enum { THRESHOLD_FLUSH, WORD_FLUSH, MARKER };

  message_t: record
    kind: kind_t;
    set: set_t;
    bin: bin_t;                        -- threshold flush only
    weight: array [bin_t] of value_t;  -- word flush uses both, threshold flush one
  end;

  entry_t: record
    marker: boolean;
    set: set_t;
    weight: value_t;
  end;

var
  private_value: array [lane_t] of array [bin_t] of value_t;
  dirty: boolean;
  end_flush: boolean;
  job_set: set_t;
  job_ops: 0..MAX_OPS;
  job_active: boolean;       -- the job in job_set has been dispatched

  channel: array [0..CHANNEL_DEPTH-1] of message_t;
  channel_count: 0..CHANNEL_DEPTH;

  queue: array [bin_t] of array [0..QUEUE_DEPTH-1] of entry_t;
  queue_count: array [bin_t] of 0..QUEUE_DEPTH;

  shared: array [set_t] of array [bin_t] of value_t;
  bank_marker: array [set_t] of array [bin_t] of boolean;
  set_busy: array [set_t] of boolean;  -- dispatched and not yet read out
  total: array [set_t] of array [bin_t] of value_t;

-- CHANNEL AND QUEUES
procedure channel_push(m: message_t);
begin
  assert channel_count < CHANNEL_DEPTH "channel overflow";
  channel[channel_count] := m;
  channel_count := channel_count + 1;
end;

procedure channel_pop();
begin
  for i := 0 to CHANNEL_DEPTH-2 do
    channel[i] := channel[i+1];
  end;
  undefine channel[CHANNEL_DEPTH-1];
  channel_count := channel_count - 1;
end;

procedure queue_push(b: bin_t; e: entry_t);
begin
  assert queue_count[b] < QUEUE_DEPTH "bank queue overflow";
  queue[b][queue_count[b]] := e;
  queue_count[b] := queue_count[b] + 1;
end;

procedure queue_pop(b: bin_t);
begin
  for i := 0 to QUEUE_DEPTH-2 do
    queue[b][i] := queue[b][i+1];
  end;
  undefine queue[b][QUEUE_DEPTH-1];
  queue_count[b] := queue_count[b] - 1;
end;

-- WORD FLUSH
procedure send_word_flush();
var m: message_t;
begin
  undefine m;
  m.kind := WORD_FLUSH;
  m.set := job_set;
  for b: bin_t do
    m.weight[b] := 0;
    for l: lane_t do
      m.weight[b] := m.weight[b] + private_value[l][b];
      private_value[l][b] := 0;
    end;
  end;
  channel_push(m);
  dirty := false;
end;

-- IN-FLIGHT SUM
function in_flight(s: set_t; b: bin_t): value_t;
var sum: value_t;
begin
  sum := 0;
  for i := 0 to CHANNEL_DEPTH-1 do
    if i < channel_count & channel[i].kind != MARKER & channel[i].set = s then
      if channel[i].kind = WORD_FLUSH then
        sum := sum + channel[i].weight[b];
      elsif channel[i].bin = b then
        sum := sum + channel[i].weight[b];
      end;
    end;
  end;
  for i := 0 to QUEUE_DEPTH-1 do
    if i < queue_count[b] then
      if !queue[b][i].marker & queue[b][i].set = s then
        sum := sum + queue[b][i].weight;
      end;
    end;
  end;
  return sum;
end;

function private_sum(b: bin_t): value_t;
var sum: value_t;
begin
  sum := 0;
  for l: lane_t do
    sum := sum + private_value[l][b];
  end;
  return sum;
end;

startstate
begin
  for l: lane_t do
    for b: bin_t do
      private_value[l][b] := 0;
    end;
  end;
  dirty := false;
  end_flush := false;
  job_set := 0;
  job_ops := 0;
  job_active := true;
  undefine channel;
  channel_count := 0;
  undefine queue;
  for b: bin_t do
    queue_count[b] := 0;
  end;
  for s: set_t do
    for b: bin_t do
      shared[s][b] := 0;
      bank_marker[s][b] := false;
      total[s][b] := 0;
    end;
    set_busy[s] := false;
  end;
  set_busy[0] := true;
end;

-- PIXEL UPDATE INTO CSW_PRIVATE
ruleset l: lane_t; b: bin_t; positive: boolean do
  rule "pixel update"
    job_active & !end_flush & job_ops < MAX_OPS & channel_count < CHANNEL_DEPTH
  ==>
  var w: value_t;
      m: message_t;
  begin
    w := positive ? 1 : -1;
    job_ops := job_ops + 1;
    total[job_set][b] := total[job_set][b] + w;
    private_value[l][b] := private_value[l][b] + w;
    dirty := true;
    if private_value[l][b] >= THRESHOLD | private_value[l][b] <= -THRESHOLD then
      undefine m;
      m.kind := THRESHOLD_FLUSH;
      m.set := job_set;
      m.bin := b;
      for c: bin_t do
        m.weight[c] := 0;
      end;
      m.weight[b] := private_value[l][b];
      private_value[l][b] := 0;
      channel_push(m);
    end;
  end;
end;

-- SWEEP
rule "sweep flush"
  job_active & !end_flush & dirty & channel_count < CHANNEL_DEPTH
==>
begin
  send_word_flush();
end;

-- END FLUSH AND MARKER
rule "marker arrives"
  job_active & !end_flush
==>
begin
  end_flush := true;
end;

rule "end flush word"
  end_flush & dirty & channel_count < CHANNEL_DEPTH
==>
begin
  send_word_flush();
end;

rule "marker leaves"
  end_flush & !dirty & channel_count < CHANNEL_DEPTH
==>
var m: message_t;
begin
  undefine m;
  m.kind := MARKER;
  m.set := job_set;
  channel_push(m);
  end_flush := false;
  job_ops := 0;
  job_active := false;
  job_set := 1 - job_set;
end;

-- NEXT JOB DISPATCH
rule "dispatch"
  !job_active & !set_busy[job_set]
==>
begin
  set_busy[job_set] := true;
  job_active := true;
end;

-- CSW_CONFLICT: SPLIT TO BANKS
rule "conflict takes a message"
  channel_count > 0
==>
var m: message_t;
    e: entry_t;
    fits: boolean;
begin
  m := channel[0];
  fits := true;
  for b: bin_t do
    if queue_count[b] = QUEUE_DEPTH then
      fits := false;
    end;
  end;
  -- a beat leaves only when all its lanes fit, a marker enters every queue at once
  if fits then
    for b: bin_t do
      undefine e;
      e.set := m.set;
      if m.kind = MARKER then
        e.marker := true;
        queue_push(b, e);
      elsif m.kind = WORD_FLUSH | m.bin = b then
        e.marker := false;
        e.weight := m.weight[b];
        if e.weight != 0 then
          queue_push(b, e);
        end;
      end;
    end;
    channel_pop();
  end;
end;

-- CSW_BINS: ACCUMULATE AND RETIRE
ruleset b: bin_t do
  rule "bank pops"
    queue_count[b] > 0
  ==>
  var e: entry_t;
  begin
    e := queue[b][0];
    if !set_busy[e.set] | bank_marker[e.set][b] then
      error "entry for a set that is not accumulating";
    end;
    if e.marker then
      bank_marker[e.set][b] := true;
    else
      shared[e.set][b] := shared[e.set][b] + e.weight;
    end;
    queue_pop(b);
  end;
end;

-- CSW_OUT: READOUT AND RELEASE
ruleset s: set_t do
  rule "readout"
    set_busy[s] & bank_marker[s][0] & bank_marker[s][1]
  ==>
  begin
    for b: bin_t do
      if shared[s][b] != total[s][b] then
        error "drained set does not hold its job's sum";
      end;
      shared[s][b] := 0;
      total[s][b] := 0;
      bank_marker[s][b] := false;
    end;
    set_busy[s] := false;
  end;
end;

-- DATA: PRIVATE + IN FLIGHT + SHARED = TOTAL
ruleset b: bin_t do
  invariant "conservation"
    private_sum(b) + in_flight(job_set, b) + shared[job_set][b] = total[job_set][b] &
    in_flight(1 - job_set, b) + shared[1 - job_set][b] = total[1 - job_set][b]
end;

invariant "marker not early"
  forall s: set_t do
    forall b: bin_t do
      bank_marker[s][b] -> (in_flight(s, b) = 0)
    end
  end;
