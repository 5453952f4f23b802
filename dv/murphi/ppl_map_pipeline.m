const
  LPAS: 2;
  SLOTS: 2;
  INFLIGHT: 2;

type
  lpa_t: scalarset(LPAS);
  slot_t: scalarset(SLOTS);
  flight_index_t: 0..INFLIGHT-1;
  flight_count_t: 0..INFLIGHT;

  -- a ppa is named by the slot whose program wrote it
  entry_kind_t: enum {UNMAPPED, TAG, PPA};
  entry_t: record
    kind: entry_kind_t;
    slot: slot_t;
  end;

  -- both lpas share one 256-bit dram word
  word_t: array [lpa_t] of entry_t;

  op_kind_t: enum {INSTALL, TRIM, COMMIT, REMAP, TRIM_RANGE};
  op_t: record
    kind: op_kind_t;
    lpa: lpa_t;
    slot: slot_t;
  end;

  source_t: enum {HOST, TRIMMER, COMMITTER, COLLECTOR};
  head_t: record
    valid: boolean;
    op: op_t;
  end;

  stage_t: enum {READING, EVALUATE, WRITING, RETIRE};
  flight_t: record
    stage: stage_t;
    op: op_t;
    value: entry_t;
    emits: boolean;
    behind_trim: boolean;
  end;

  write_t: record
    lpa: lpa_t;
    value: entry_t;
  end;

  snapshot_state_t: enum {SNAPSHOT_IDLE, SNAPSHOT_LOCKED};

var
  heads: array [source_t] of head_t;

  flight: array [flight_index_t] of flight_t;
  flight_count: flight_count_t;

  dram: word_t;
  writes: array [flight_index_t] of write_t;
  write_count: flight_count_t;

  trim_range: array [lpa_t] of boolean;
  snapshot: snapshot_state_t;

  -- ghost state
  reference: word_t;
  trim_pending: array [lpa_t] of boolean;

procedure set_unmapped(var e: entry_t);
begin
  e.kind := UNMAPPED;
  undefine e.slot;
end;

procedure set_entry(var e: entry_t; kind: entry_kind_t; s: slot_t);
begin
  e.kind := kind;
  e.slot := s;
end;

function same_entry(x: entry_t; y: entry_t): boolean;
begin
  if x.kind != y.kind then
    return false;
  end;
  if x.kind = UNMAPPED then
    return true;
  end;
  return x.slot = y.slot;
end;

function is_entry(e: entry_t; kind: entry_kind_t; s: slot_t): boolean;
begin
  return e.kind = kind & e.slot = s;
end;

-- hazard tracker

function in_flight(l: lpa_t): boolean;
begin
  for i: flight_index_t do
    if i < flight_count then
      if flight[i].op.lpa = l then
        return true;
      end;
    end;
  end;
  return false;
end;

function trim_active(): boolean;
begin
  return exists l: lpa_t do trim_range[l] end;
end;

-- a head waits while its lpa is in flight, in the locked segment or in the trim range, and
-- the trim range covers an lpa until that lpa's own trim operation has issued
function must_wait(src: source_t): boolean;
var
  l: lpa_t;
begin
  l := heads[src].op.lpa;
  if in_flight(l) then
    return true;
  end;
  if snapshot != SNAPSHOT_IDLE then
    return true;
  end;
  if src != TRIMMER & trim_range[l] then
    return true;
  end;
  return false;
end;

function map_operation(src: source_t): boolean;
begin
  return heads[src].valid & heads[src].op.kind != TRIM_RANGE;
end;

-- arbiter
function can_issue(src: source_t): boolean;
begin
  return map_operation(src) & flight_count < INFLIGHT & !must_wait(src);
end;

function any_can_issue(): boolean;
begin
  for src: source_t do
    if can_issue(src) then
      return true;
    end;
  end;
  return false;
end;

-- pipeline stages

procedure evaluate(i: flight_index_t);
var
  l: lpa_t;
  old: entry_t;
  new: entry_t;
  op: op_t;
begin
  op := flight[i].op;
  l := op.lpa;
  old := flight[i].value;

  assert same_entry(old, reference[l]) "operation read a value other than the last write to its lpa";
  if flight[i].behind_trim then
    assert !trim_pending[l] "host operation overtook an older trim";
  end;

  undefine new;
  switch op.kind
    case INSTALL:
      set_entry(new, TAG, op.slot);
    case TRIM:
      if old.kind != UNMAPPED then
        set_unmapped(new);
      end;
      trim_pending[l] := false;
    case COMMIT:
      if is_entry(old, TAG, op.slot) then
        set_entry(new, PPA, op.slot);
      else
        cover "commit finds a newer value" old.kind = TAG;
      end;
    case REMAP:
      if is_entry(old, PPA, op.slot) then
        for s: slot_t do
          if s != op.slot then
            set_entry(new, PPA, s);
          end;
        end;
      else
        cover "remap finds a newer value" true;
      end;
  end;

  -- a write goes to dram with the strobes of this entry only
  flight[i].emits := !isundefined(new.kind);
  if flight[i].emits then
    if op.kind = COMMIT then
      assert is_entry(reference[l], TAG, op.slot) "commit overwrote newer data";
    end;
    if op.kind = REMAP then
      assert is_entry(reference[l], PPA, op.slot) "remap overwrote newer data";
    end;
    reference[l] := new;
    writes[write_count].lpa := l;
    writes[write_count].value := new;
    write_count := write_count + 1;
    flight[i].stage := WRITING;
  else
    flight[i].stage := RETIRE;
  end;

  -- only the lpa is kept once the operation has been evaluated
  undefine flight[i].value;
  undefine flight[i].op;
  flight[i].op.lpa := l;
  undefine flight[i].behind_trim;
end;

-- the delta, or the ledger event of an install, leaves at retirement in pipeline order
procedure retire(k: flight_index_t);
begin
  if flight[k].emits then
    assert !exists j: flight_index_t do
      j < k & (flight[j].stage = WRITING | flight[j].stage = RETIRE) & flight[j].emits
    end "delta out of pipeline order";
  end;
  for i: flight_index_t do
    if i >= k & i + 1 < flight_count then
      flight[i] := flight[i + 1];
    end;
  end;
  flight_count := flight_count - 1;
  undefine flight[flight_count];
end;

function oldest_unevaluated(): flight_count_t;
begin
  for i: flight_index_t do
    if i < flight_count then
      if flight[i].stage = READING | flight[i].stage = EVALUATE then
        return i;
      end;
    end;
  end;
  return INFLIGHT;
end;

procedure issue(src: source_t);
var
  l: lpa_t;
begin
  l := heads[src].op.lpa;
  undefine flight[flight_count];
  flight[flight_count].stage := READING;
  flight[flight_count].op := heads[src].op;
  flight[flight_count].behind_trim := src = HOST & trim_pending[l];
  flight_count := flight_count + 1;
  if src = TRIMMER then
    trim_range[l] := false;
  end;
  undefine heads[src].op;
  heads[src].valid := false;
end;

-- dram reads and writes on the map's id complete in order, each after any number of cycles

procedure dram_read_response();
var
  done: boolean;
begin
  done := false;
  for i: flight_index_t do
    if !done & i < flight_count then
      if flight[i].stage = READING then
        flight[i].value := dram[flight[i].op.lpa];
        flight[i].stage := EVALUATE;
        done := true;
      end;
    end;
  end;
end;

procedure dram_write_response();
var
  done: boolean;
begin
  dram[writes[0].lpa] := writes[0].value;
  for w: flight_index_t do
    if w + 1 < write_count then
      writes[w] := writes[w + 1];
    end;
  end;
  write_count := write_count - 1;
  undefine writes[write_count];

  done := false;
  for i: flight_index_t do
    if !done & i < flight_count then
      if flight[i].stage = WRITING then
        flight[i].stage := RETIRE;
        done := true;
      end;
    end;
  end;
end;

function reading(): boolean;
begin
  return exists i: flight_index_t do i < flight_count & flight[i].stage = READING end;
end;

function writing(): boolean;
begin
  return write_count > 0;
end;

-- one clock retires, evaluates and issues, with the arbiter's grant as the choice

procedure clock(read_response: boolean; write_response: boolean; granted: boolean; src: source_t);
var
  i: flight_count_t;
begin
  if read_response then
    dram_read_response();
  end;
  if write_response then
    dram_write_response();
  end;

  cover "an operation waits for an older one on its lpa"
    exists other: source_t do map_operation(other) & in_flight(heads[other].op.lpa) end;
  cover "a host operation waits for the trim range"
    map_operation(HOST) & trim_range[heads[HOST].op.lpa];
  cover "an operation issues past a blocked head"
    granted & exists other: source_t do
      other != src & map_operation(other) & must_wait(other)
    end;
  cover "an operation issues beside one in flight on the same dram word"
    granted & flight_count > 0;
  cover "a snapshot waits for operations in flight"
    snapshot = SNAPSHOT_LOCKED & flight_count > 0;

  -- a head that the rules do not hold back must not wait for another source
  if !granted then
    for other: source_t do
      if map_operation(other) then
        assert must_wait(other) | flight_count = INFLIGHT
          "a blocked head of one source held back another source";
      end;
    end;
  end;

  if flight_count > 0 then
    if flight[0].stage = RETIRE then
      retire(0);
    end;
  end;

  i := oldest_unevaluated();
  if i < INFLIGHT then
    if flight[i].stage = EVALUATE then
      evaluate(i);
    end;
  end;

  if granted then
    issue(src);
  end;

  -- one trim expands at a time, and its lpa stays in the range until its operation issues
  if heads[HOST].valid then
    if heads[HOST].op.kind = TRIM_RANGE & !trim_active() then
      trim_range[heads[HOST].op.lpa] := true;
      trim_pending[heads[HOST].op.lpa] := true;
      heads[TRIMMER] := heads[HOST];
      heads[TRIMMER].op.kind := TRIM;
      undefine heads[HOST].op;
      heads[HOST].valid := false;
    end;
  end;
end;

startstate
  for src: source_t do
    heads[src].valid := false;
    undefine heads[src].op;
  end;
  undefine flight;
  flight_count := 0;
  undefine writes;
  write_count := 0;
  for l: lpa_t do
    set_unmapped(dram[l]);
    set_unmapped(reference[l]);
    trim_pending[l] := false;
    trim_range[l] := false;
  end;
  snapshot := SNAPSHOT_IDLE;
end;

ruleset src: source_t; read_response: boolean; write_response: boolean do
  rule "clock with a grant"
    can_issue(src) & (!read_response | reading()) & (!write_response | writing())
  ==>
  begin
    clock(read_response, write_response, true, src);
  end;
end;

ruleset read_response: boolean; write_response: boolean do
  rule "clock without a grant"
    !any_can_issue() & (!read_response | reading()) & (!write_response | writing())
    & (flight_count > 0 | exists src: source_t do heads[src].valid end)
  ==>
  begin
    clock(read_response, write_response, false, HOST);
  end;
end;

-- requests arrive at empty source heads

ruleset l: lpa_t; s: slot_t do
  rule "host install"
    !heads[HOST].valid
  ==>
  begin
    heads[HOST].valid := true;
    undefine heads[HOST].op;
    heads[HOST].op.kind := INSTALL;
    heads[HOST].op.lpa := l;
    heads[HOST].op.slot := s;
  end;

  -- a program completes for a slot whose tag the map held
  rule "program commit"
    !heads[COMMITTER].valid & is_entry(reference[l], TAG, s)
  ==>
  begin
    heads[COMMITTER].valid := true;
    undefine heads[COMMITTER].op;
    heads[COMMITTER].op.kind := COMMIT;
    heads[COMMITTER].op.lpa := l;
    heads[COMMITTER].op.slot := s;
  end;

  -- a relocation of a unit that the map held, from the ppa of slot s to the other ppa
  rule "gc remap"
    !heads[COLLECTOR].valid & is_entry(reference[l], PPA, s)
  ==>
  begin
    heads[COLLECTOR].valid := true;
    undefine heads[COLLECTOR].op;
    heads[COLLECTOR].op.kind := REMAP;
    heads[COLLECTOR].op.lpa := l;
    heads[COLLECTOR].op.slot := s;
  end;
end;

ruleset l: lpa_t do
  rule "host trim"
    !heads[HOST].valid
  ==>
  begin
    heads[HOST].valid := true;
    undefine heads[HOST].op;
    heads[HOST].op.kind := TRIM_RANGE;
    heads[HOST].op.lpa := l;
  end;

end;

-- a snapshot locks the segment, waits for its operations to retire, reads and unlocks

rule "snapshot lock"
  snapshot = SNAPSHOT_IDLE
==>
begin
  snapshot := SNAPSHOT_LOCKED;
end;

-- the range of the trim being expanded does not hold the snapshot, and a chunk not yet issued
-- waits for the lock
rule "snapshot read and unlock"
  snapshot = SNAPSHOT_LOCKED & flight_count = 0
==>
begin
  cover "a snapshot completes inside the range of a trim being expanded" trim_active();
  for l: lpa_t do
    assert same_entry(dram[l], reference[l]) "snapshot read a value other than the last write";
  end;
  snapshot := SNAPSHOT_IDLE;
end;

invariant "dram holds the last write to every lpa with no write outstanding"
  forall l: lpa_t do
    (!exists w: flight_index_t do w < write_count & writes[w].lpa = l end)
    -> same_entry(dram[l], reference[l])
  end;

invariant "at most one operation per lpa in flight"
  forall i: flight_index_t do
    forall j: flight_index_t do
      (i < j & j < flight_count) -> flight[i].op.lpa != flight[j].op.lpa
    end
  end;

liveness "the pipeline drains"
  flight_count = 0 & !trim_active() & snapshot = SNAPSHOT_IDLE
  & forall src: source_t do !heads[src].valid end;
