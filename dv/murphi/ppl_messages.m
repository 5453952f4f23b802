const
  LPAS: 2;
  SLOTS: 2;
  SUPERBLOCKS: 4;
  DATA_UNITS: 1;
  DUMP_UNITS: 2;
  UNITS: 2;
  POSITIONS: 10;
  PAGE_RECORDS: 1;
  LOG_INFLIGHT: 2;
  MAX_AGE: 1;
  MAX_STOPS: 2;
  MAX_PAGE_NO: 19;
  LOG_RESERVE: 1 + MAX_STOPS * LOG_INFLIGHT;

type
  lpa_t: scalarset(LPAS);
  slot_t: scalarset(SLOTS);
  sb_t: scalarset(SUPERBLOCKS);
  unit_t: 0..UNITS-1;
  fill_t: 0..UNITS;
  age_t: 0..MAX_AGE;
  floor_t: 0..MAX_AGE+1;
  position_t: 0..POSITIONS-1;
  position_count_t: 0..POSITIONS;
  page_no_t: 0..MAX_PAGE_NO;
  mount_t: 0..MAX_STOPS;
  stop_count_t: 0..MAX_STOPS;
  valid_t: 0..LPAS;
  pending_t: 0..SLOTS+1;
  queue_index_t: 0..SLOTS-1;
  queue_count_t: 0..SLOTS;
  record_count_t: 0..PAGE_RECORDS;

  entry_kind_t: enum {UNMAPPED, TAG, PPA};
  entry_t: record
    kind: entry_kind_t;
    slot: slot_t;
    sb: sb_t;
    unit: unit_t;
  end;
  image_t: array [lpa_t] of entry_t;

  -- a log page is kept as the last value it assigns to each lpa
  effect_t: record
    touched: array [lpa_t] of boolean;
    value: image_t;
  end;

  cell_kind_t: enum {ERASED, JUNK, DATA};
  cell_t: record
    kind: cell_kind_t;
    lpa: lpa_t;
    age: age_t;
  end;

  slot_state_t: enum {HOST, QUEUED, PROGRAM, COMMIT, DONE};
  slot_entry_t: record
    state: slot_state_t;
    lpa: lpa_t;
    age: age_t;
    old: entry_t;
    superseded: boolean;
    pins: 0..1;
    sb: sb_t;
    unit: unit_t;
  end;

  sb_state_t: enum {FREE, OPEN, CLOSED, RELEASING, RELEASED, DUMP};
  sb_entry_t: record
    state: sb_state_t;
    slc: boolean;
    fill: fill_t;
    valid: valid_t;
    pending: pending_t;
    release_page: page_no_t;
  end;

  read_state_t: enum {READ_IDLE, READ_HIT, READ_FLASH};
  read_entry_t: record
    state: read_state_t;
    lpa: lpa_t;
    age: age_t;
    slot: slot_t;
    sb: sb_t;
    unit: unit_t;
  end;

  gc_state_t: enum {GC_IDLE, GC_PROGRAM, GC_REMAP};
  gc_entry_t: record
    state: gc_state_t;
    lpa: lpa_t;
    age: age_t;
    from_sb: sb_t;
    from_unit: unit_t;
    to_sb: sb_t;
    to_unit: unit_t;
  end;


  page_state_t: enum {EMPTY, PROGRAMMING, GOOD, TORN};
  page_t: record
    state: page_state_t;
    page_no: page_no_t;
    mount: mount_t;
    effect: effect_t;
    snapshot: boolean;
    commit: boolean;
    summary: boolean;
    counts: array [sb_t] of valid_t;
    live: boolean;
  end;

  mode_t: enum {RUN, DUMP_PROGRAMS, DUMP_SLOTS, DUMP_FLUSH, DUMP_COMMIT, TEAR, OFF, MOUNT};

var
  mode: mode_t;
  stops: stop_count_t;
  mount: mount_t;
  clean: boolean;

  map: image_t;
  slots: array [slot_t] of slot_entry_t;
  queue: array [queue_index_t] of slot_t;
  queue_count: queue_count_t;

  sbs: array [sb_t] of sb_entry_t;
  flash: array [sb_t] of array [unit_t] of cell_t;

  host_read: read_entry_t;
  gc: gc_entry_t;

  stage: effect_t;
  stage_count: record_count_t;
  stage_snapshot: boolean;

  log: array [position_t] of page_t;
  write_position: position_count_t;
  next_page_no: page_no_t;
  durable_page_no: page_no_t;
  log_inflight: 0..LOG_INFLIGHT;

  -- ghost state
  trim_age: array [lpa_t] of age_t;
  stop_durable_page_no: page_no_t;

-- entries

procedure set_unmapped(var e: entry_t);
begin
  e.kind := UNMAPPED;
  undefine e.slot;
  undefine e.sb;
  undefine e.unit;
end;

procedure set_tag(var e: entry_t; s: slot_t);
begin
  e.kind := TAG;
  e.slot := s;
  undefine e.sb;
  undefine e.unit;
end;

procedure set_ppa(var e: entry_t; b: sb_t; u: unit_t);
begin
  e.kind := PPA;
  undefine e.slot;
  e.sb := b;
  e.unit := u;
end;

function is_tag(e: entry_t; s: slot_t): boolean;
begin
  return e.kind = TAG & e.slot = s;
end;

function is_ppa(e: entry_t; b: sb_t; u: unit_t): boolean;
begin
  return e.kind = PPA & e.sb = b & e.unit = u;
end;

function in_sb(e: entry_t; b: sb_t): boolean;
begin
  return e.kind = PPA & e.sb = b;
end;

function same_entry(x: entry_t; y: entry_t): boolean;
begin
  if x.kind != y.kind then
    return false;
  end;
  switch x.kind
    case UNMAPPED:
      return true;
    case TAG:
      return x.slot = y.slot;
    case PPA:
      return x.sb = y.sb & x.unit = y.unit;
  end;
end;

-- durable view of the map, in which a tag stands for its slot's durable old value
function durable_value(l: lpa_t): entry_t;
begin
  if map[l].kind = TAG then
    return slots[map[l].slot].old;
  end;
  return map[l];
end;

function capacity(b: sb_t): fill_t;
begin
  if sbs[b].slc then
    return DUMP_UNITS;
  end;
  return DATA_UNITS;
end;

function holds_current(e: entry_t; l: lpa_t): boolean;
begin
  switch e.kind
    case UNMAPPED:
      return trim_age[l] = 0;
    case TAG:
      return slots[e.slot].state != HOST & slots[e.slot].state != DONE
        & slots[e.slot].lpa = l & slots[e.slot].age = 0 & !slots[e.slot].superseded;
    case PPA:
      return flash[e.sb][e.unit].kind = DATA & flash[e.sb][e.unit].lpa = l
        & flash[e.sb][e.unit].age = 0;
  end;
end;

function running(): boolean;
begin
  return mode = RUN | mode = DUMP_PROGRAMS | mode = DUMP_SLOTS | mode = DUMP_FLUSH
    | mode = DUMP_COMMIT | mode = MOUNT;
end;

-- ghost versions

procedure age_up(var a: age_t);
begin
  if a < MAX_AGE then
    a := a + 1;
  end;
end;

-- every copy of the lpa becomes one version older
procedure new_version(l: lpa_t);
begin
  for s: slot_t do
    if slots[s].state != HOST then
      if slots[s].lpa = l then
        age_up(slots[s].age);
      end;
    end;
  end;
  for b: sb_t do
    for u: unit_t do
      if flash[b][u].kind = DATA then
        if flash[b][u].lpa = l then
          age_up(flash[b][u].age);
        end;
      end;
    end;
  end;
  if gc.state != GC_IDLE then
    if gc.lpa = l then
      age_up(gc.age);
    end;
  end;
  if host_read.state != READ_IDLE then
    if host_read.lpa = l then
      age_up(host_read.age);
    end;
  end;
  age_up(trim_age[l]);
end;

-- slot queue

procedure queue_pop();
begin
  for i: queue_index_t do
    if i + 1 < queue_count then
      queue[i] := queue[i + 1];
    end;
  end;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
end;

procedure queue_remove(s: slot_t);
var
  j: queue_count_t;
begin
  j := 0;
  for i: queue_index_t do
    if i < queue_count then
      if queue[i] != s then
        queue[j] := queue[i];
        j := j + 1;
      end;
    end;
  end;
  assert j + 1 = queue_count "slot missing from its queue";
  queue_count := j;
  undefine queue[queue_count];
end;

function in_queue(s: slot_t): boolean;
begin
  for i: queue_index_t do
    if i < queue_count then
      if queue[i] = s then
        return true;
      end;
    end;
  end;
  return false;
end;

function slot_referenced(s: slot_t): boolean;
begin
  for l: lpa_t do
    if is_tag(map[l], s) then
      return true;
    end;
  end;
  if host_read.state = READ_HIT then
    if host_read.slot = s then
      return true;
    end;
  end;
  return in_queue(s);
end;

procedure clear_slot(s: slot_t);
begin
  undefine slots[s];
  slots[s].state := HOST;
end;

-- single release gate
procedure release_gate(s: slot_t);
begin
  if mode = RUN & slots[s].state = DONE & slots[s].pins = 0 then
    assert !slot_referenced(s) "slot released while referenced";
    clear_slot(s);
  end;
end;

-- log replay

procedure apply_effect(var image: image_t; effect: effect_t);
begin
  for l: lpa_t do
    if effect.touched[l] then
      image[l] := effect.value[l];
    end;
  end;
end;

procedure apply_page(var image: image_t; p: position_t);
begin
  apply_effect(image, log[p].effect);
end;

procedure clear_effect(var effect: effect_t);
begin
  for l: lpa_t do
    effect.touched[l] := false;
    undefine effect.value[l];
  end;
end;

procedure clear_stage();
begin
  clear_effect(stage);
  stage_count := 0;
  stage_snapshot := false;
end;

-- replay of the anchor and the live pages up to a page number
procedure replay_live(var image: image_t; last_page_no: page_no_t; with_inflight: boolean);
begin
  for l: lpa_t do
    set_unmapped(image[l]);
  end;
  for p: position_t do
    if log[p].state = GOOD | (with_inflight & log[p].state = PROGRAMMING) then
      if log[p].live & log[p].page_no <= last_page_no then
        apply_page(image, p);
      end;
    end;
  end;
end;

function durable_refers(b: sb_t): boolean;
var
  image: image_t;
begin
  replay_live(image, durable_page_no, false);
  for l: lpa_t do
    if in_sb(image[l], b) then
      return true;
    end;
  end;
  return false;
end;

-- superblock release and erase

-- erase only after the reads that found a ppa in the superblock have been queued
procedure erase_test(b: sb_t);
begin
  if (mode = RUN | mode = MOUNT) & sbs[b].state = RELEASED
     & !(host_read.state = READ_FLASH & host_read.sb = b) then
    assert sbs[b].valid = 0 & sbs[b].pending = 0 "erase of a superblock in use";
    assert !durable_refers(b) "erase of a superblock that durable state refers to";
    assert !(exists l: lpa_t do in_sb(map[l], b) end) "erase of a mapped superblock";
    for u: unit_t do
      undefine flash[b][u];
      flash[b][u].kind := ERASED;
    end;
    sbs[b].state := FREE;
    sbs[b].slc := false;
    sbs[b].fill := 0;
    sbs[b].valid := 0;
    sbs[b].pending := 0;
  end;
end;

procedure release_test(b: sb_t);
begin
  if sbs[b].state = RELEASING then
    if sbs[b].release_page <= durable_page_no then
      sbs[b].state := RELEASED;
      undefine sbs[b].release_page;
      erase_test(b);
    end;
  end;
end;

-- the page that holds, or will hold, the newest record
function current_page(): page_no_t;
begin
  if stage_count > 0 then
    return next_page_no;
  end;
  return next_page_no - 1;
end;

-- a closed superblock with no valid units and nothing outstanding waits for its release page
procedure empty_test(b: sb_t);
begin
  if sbs[b].state = CLOSED & sbs[b].valid = 0 & sbs[b].pending = 0 then
    sbs[b].state := RELEASING;
    sbs[b].release_page := current_page();
    release_test(b);
  end;
end;

procedure valid_down(b: sb_t);
begin
  assert sbs[b].valid > 0 "valid count underflow";
  assert sbs[b].state = OPEN | sbs[b].state = CLOSED | sbs[b].state = DUMP
    "delta out of a superblock that holds no data";
  sbs[b].valid := sbs[b].valid - 1;
  cover "a relocation source empties with its relocation outstanding"
    sbs[b].valid = 0 & gc.state != GC_IDLE & gc.from_sb = b;
  empty_test(b);
end;

procedure valid_up(b: sb_t);
begin
  assert sbs[b].state = OPEN | sbs[b].state = CLOSED | sbs[b].state = DUMP
    "delta into a superblock that is released or free";
  assert sbs[b].valid < LPAS "valid count overflow";
  sbs[b].valid := sbs[b].valid + 1;
end;

procedure pending_down(b: sb_t);
begin
  assert sbs[b].pending > 0 "pending count underflow";
  sbs[b].pending := sbs[b].pending - 1;
  empty_test(b);
end;

-- log writer

procedure stage_delta(l: lpa_t; value: entry_t);
begin
  assert stage_count < PAGE_RECORDS "staging overflow";
  assert value.kind != TAG "a tag reached the log";
  stage.touched[l] := true;
  stage.value[l] := value;
  stage_count := stage_count + 1;
end;

-- the anchor moves to the newest durable snapshot and older pages are reclaimed
procedure move_anchor();
var
  k: position_t;
  base: page_no_t;
begin
  k := 0;
  for p: position_t do
    if p > 0 & log[p].state = GOOD then
      if log[p].live & log[p].page_no <= durable_page_no & log[p].snapshot then
        k := p;
      end;
    end;
  end;
  if k > 0 then
    for p: position_t do
      if p + k < POSITIONS then
        log[p] := log[p + k];
      else
        undefine log[p];
        log[p].state := EMPTY;
      end;
    end;
    write_position := write_position - k;
    base := log[0].page_no;
    for p: position_t do
      if log[p].state != EMPTY then
        assert log[p].page_no >= base "page older than the anchor";
        log[p].page_no := log[p].page_no - base;
      end;
    end;
    next_page_no := next_page_no - base;
    durable_page_no := durable_page_no - base;
    for b: sb_t do
      if sbs[b].state = RELEASING then
        if sbs[b].release_page >= base then
          sbs[b].release_page := sbs[b].release_page - base;
        else
          sbs[b].release_page := 0;
        end;
      end;
    end;
  end;
end;

procedure advance_durable();
var
  found: boolean;
begin
  found := true;
  while found do
    found := false;
    for p: position_t do
      if !found & log[p].state = GOOD then
        if log[p].live & log[p].page_no = durable_page_no + 1 then
          found := true;
          durable_page_no := log[p].page_no;
        end;
      end;
    end;
  end;
  for b: sb_t do
    release_test(b);
  end;
  move_anchor();
end;

-- pages a dump would still write: a page for every record that staging and every slot or
-- relocation in flight can produce, since a timer may close a page early, and the commit record
function dump_pages(extra: 0..1): 0..PAGE_RECORDS+SLOTS+4;
var
  records: 0..PAGE_RECORDS+SLOTS+3;
begin
  records := stage_count + extra;
  if stage_snapshot then
    records := records + 1;
  end;
  for s: slot_t do
    if slots[s].state = QUEUED | slots[s].state = PROGRAM | slots[s].state = COMMIT then
      records := records + 1;
    end;
  end;
  if gc.state != GC_IDLE then
    records := records + 1;
  end;
  return records + 1;
end;

-- free positions beyond what a dump would need
function log_slack(extra: 0..1): 0..POSITIONS;
begin
  if POSITIONS - write_position < dump_pages(extra) then
    return 0;
  end;
  return POSITIONS - write_position - dump_pages(extra);
end;

-- the reserve holds the snapshot page that moves the replay start and the pages that each
-- stop can tear, beyond the dump's own pages
function log_room(): boolean;
begin
  return log_slack(1) > LOG_RESERVE;
end;

-- superblock placement

function open_sb_exists(): boolean;
begin
  for b: sb_t do
    if sbs[b].state = OPEN then
      return true;
    end;
  end;
  return false;
end;

function can_place(b: sb_t): boolean;
begin
  return (sbs[b].state = OPEN & sbs[b].fill < capacity(b))
    | (sbs[b].state = FREE & !open_sb_exists());
end;

procedure place(b: sb_t);
begin
  if sbs[b].state = FREE then
    sbs[b].state := OPEN;
  end;
  sbs[b].pending := sbs[b].pending + 1;
  sbs[b].fill := sbs[b].fill + 1;
  if sbs[b].fill = capacity(b) then
    sbs[b].state := CLOSED;
    cover "a superblock closes empty with its program outstanding" sbs[b].valid = 0;
    empty_test(b);
  end;
end;

function dump_sb_exists(): boolean;
begin
  for b: sb_t do
    if sbs[b].state = DUMP then
      return true;
    end;
  end;
  return false;
end;

-- a cell that nothing can read any more is only kept as junk
procedure scrub();
var
  image: image_t;
  keep: array [sb_t] of array [unit_t] of boolean;
begin
  for b: sb_t do
    for u: unit_t do
      keep[b][u] := false;
    end;
  end;
  for l: lpa_t do
    if map[l].kind = PPA then
      keep[map[l].sb][map[l].unit] := true;
    end;
  end;
  for s: slot_t do
    if slots[s].state != HOST then
      if slots[s].old.kind = PPA then
        keep[slots[s].old.sb][slots[s].old.unit] := true;
      end;
      if slots[s].state = COMMIT then
        keep[slots[s].sb][slots[s].unit] := true;
      end;
    end;
  end;
  if host_read.state = READ_FLASH then
    keep[host_read.sb][host_read.unit] := true;
  end;
  if gc.state != GC_IDLE then
    keep[gc.from_sb][gc.from_unit] := true;
    if gc.state = GC_REMAP then
      keep[gc.to_sb][gc.to_unit] := true;
    end;
  end;
  for l: lpa_t do
    if stage.touched[l] then
      if stage.value[l].kind = PPA then
        keep[stage.value[l].sb][stage.value[l].unit] := true;
      end;
    end;
  end;
  for p: position_t do
    if log[p].state = GOOD | log[p].state = PROGRAMMING then
      for l: lpa_t do
        if log[p].effect.touched[l] then
          if log[p].effect.value[l].kind = PPA then
            keep[log[p].effect.value[l].sb][log[p].effect.value[l].unit] := true;
          end;
        end;
      end;
    end;
  end;
  for b: sb_t do
    for u: unit_t do
      if flash[b][u].kind = DATA & !keep[b][u] then
        flash[b][u].kind := JUNK;
        undefine flash[b][u].lpa;
        undefine flash[b][u].age;
      end;
    end;
  end;
end;

-- the open page is programmed as soon as a position and a program place are free; a page
-- stuck on its channel stops the writer at that channel's next position, so at most one page
-- per channel is numbered beyond the durable page
procedure flush();
begin
  if running() & (stage_count > 0 | stage_snapshot) & write_position < POSITIONS
     & log_inflight < LOG_INFLIGHT & next_page_no <= durable_page_no + LOG_INFLIGHT then
    assert next_page_no < MAX_PAGE_NO "page number range of the model exceeded";
    log[write_position].state := PROGRAMMING;
    log[write_position].page_no := next_page_no;
    log[write_position].mount := mount;
    log[write_position].effect := stage;
    log[write_position].snapshot := stage_snapshot;
    log[write_position].commit := false;
    log[write_position].summary := false;
    log[write_position].live := true;
    write_position := write_position + 1;
    next_page_no := next_page_no + 1;
    log_inflight := log_inflight + 1;
    clear_stage();
  end;
end;

procedure settle();
begin
  flush();
  scrub();
end;

-- recovery

procedure recover();
var
  image: image_t;
  floor: array [lpa_t] of floor_t;
  expected: page_no_t;
  previous_mount: mount_t;
  chosen: position_count_t;
  last: position_t;
  used: position_count_t;
  done: boolean;
begin
  -- the durable floor, for a stop without a dump
  replay_live(image, durable_page_no, false);
  for l: lpa_t do
    if image[l].kind = PPA then
      assert flash[image[l].sb][image[l].unit].kind = DATA
        & flash[image[l].sb][image[l].unit].lpa = l "durable state refers to lost data";
      floor[l] := flash[image[l].sb][image[l].unit].age;
    else
      floor[l] := MAX_AGE + 1;
    end;
  end;

  -- replay from the anchor
  for p: position_t do
    if log[p].state != EMPTY then
      log[p].live := false;
    end;
  end;
  assert log[0].state = GOOD & log[0].snapshot "anchor page lost";
  for l: lpa_t do
    set_unmapped(image[l]);
  end;
  apply_page(image, 0);
  log[0].live := true;
  last := 0;
  expected := log[0].page_no + 1;
  previous_mount := log[0].mount;
  done := false;
  while !done do
    chosen := POSITIONS;
    for p: position_t do
      if log[p].state = GOOD then
        if log[p].page_no = expected then
          if chosen = POSITIONS then
            chosen := p;
          elsif log[p].mount > log[chosen].mount then
            chosen := p;
          else
            assert log[p].mount != log[chosen].mount "two pages with one number and mount";
          end;
        end;
      end;
    end;
    if chosen = POSITIONS then
      cover "replay ends at a torn page with a later page present"
        exists p: position_t do log[p].state = GOOD & log[p].page_no > expected end;
      done := true;
    elsif log[chosen].mount < previous_mount then
      cover "replay rejects a page of an older mount" true;
      done := true;
    else
      apply_page(image, chosen);
      log[chosen].live := true;
      last := chosen;
      previous_mount := log[chosen].mount;
      assert expected < MAX_PAGE_NO "page number range of the model exceeded";
      expected := expected + 1;
    end;
  end;

  -- checks against the ghost versions
  assert log[last].page_no >= stop_durable_page_no "recovery lost durable pages";
  for l: lpa_t do
    if image[l].kind = PPA then
      assert flash[image[l].sb][image[l].unit].kind = DATA
        & flash[image[l].sb][image[l].unit].lpa = l "recovered map refers to lost data";
    end;
    if clean then
      assert holds_current(image[l], l) "recovered lpa lost its last acknowledged write";
    elsif image[l].kind = PPA & floor[l] <= MAX_AGE then
      assert flash[image[l].sb][image[l].unit].age <= floor[l]
        "recovered lpa older than its durable version";
    elsif image[l].kind = UNMAPPED & floor[l] <= MAX_AGE then
      assert trim_age[l] < floor[l] | floor[l] = MAX_AGE
        "recovered lpa older than its durable version";
    end;
  end;

  -- volatile state starts empty
  map := image;
  for s: slot_t do
    clear_slot(s);
  end;
  undefine queue;
  queue_count := 0;
  undefine host_read;
  host_read.state := READ_IDLE;
  undefine gc;
  gc.state := GC_IDLE;
  clear_stage();

  cover "an older commit record with a summary is replayed"
    exists p: position_t do
      p != last & log[p].state = GOOD & log[p].live & log[p].commit & log[p].summary
    end;

  -- valid counts from the summary only when its commit record ends the log
  for b: sb_t do
    undefine sbs[b];
    sbs[b].slc := false;
    sbs[b].pending := 0;
    sbs[b].fill := 0;
    if log[last].commit & log[last].summary then
      cover "valid counts come from the summary" true;
      sbs[b].valid := log[last].counts[b];
    else
      sbs[b].valid := 0;
      for l: lpa_t do
        if in_sb(image[l], b) then
          sbs[b].valid := sbs[b].valid + 1;
        end;
      end;
    end;
    if sbs[b].valid > 0 then
      sbs[b].state := CLOSED;
    else
      sbs[b].state := RELEASED;
    end;
  end;

  -- the writer goes on after every page in the log
  used := 0;
  for p: position_t do
    if log[p].state != EMPTY then
      used := p + 1;
    end;
  end;
  write_position := used;
  next_page_no := log[last].page_no + 1;
  durable_page_no := log[last].page_no;
  log_inflight := 0;

  -- the recovered version becomes the current one
  for b: sb_t do
    for u: unit_t do
      if flash[b][u].kind = DATA then
        if is_ppa(image[flash[b][u].lpa], b, u) then
          flash[b][u].age := 0;
        else
          flash[b][u].age := MAX_AGE;
        end;
      end;
    end;
  end;
  for l: lpa_t do
    if image[l].kind = UNMAPPED then
      trim_age[l] := 0;
    else
      trim_age[l] := MAX_AGE;
    end;
  end;

  assert mount < MAX_STOPS "mount range of the model exceeded";
  mount := mount + 1;
  undefine stop_durable_page_no;

  -- the replayed headers give the start, so snapshots after the anchor count
  move_anchor();
  mode := MOUNT;
  for b: sb_t do
    erase_test(b);
  end;
end;

-- format, with one superblock reserved for the dump

ruleset d: sb_t do
  startstate "format"
    mode := RUN;
    stops := 0;
    mount := 0;
    clean := true;
    for l: lpa_t do
      set_unmapped(map[l]);
      trim_age[l] := 0;
    end;
    for s: slot_t do
      clear_slot(s);
    end;
    undefine queue;
    queue_count := 0;
    for b: sb_t do
      undefine sbs[b];
      sbs[b].slc := false;
      sbs[b].fill := 0;
      sbs[b].valid := 0;
      sbs[b].pending := 0;
      sbs[b].state := FREE;
      for u: unit_t do
        undefine flash[b][u];
        flash[b][u].kind := ERASED;
      end;
    end;
    sbs[d].state := DUMP;
    sbs[d].slc := true;
    undefine host_read;
    host_read.state := READ_IDLE;
    undefine gc;
    gc.state := GC_IDLE;
    clear_stage();
    for p: position_t do
      undefine log[p];
      log[p].state := EMPTY;
    end;
    log[0].state := GOOD;
    log[0].page_no := 0;
    log[0].mount := 0;
    log[0].snapshot := true;
    for l: lpa_t do
      log[0].effect.touched[l] := true;
      set_unmapped(log[0].effect.value[l]);
    end;
    log[0].commit := false;
    log[0].summary := false;
    log[0].live := true;
    write_position := 1;
    next_page_no := 1;
    durable_page_no := 0;
    log_inflight := 0;
      undefine stop_durable_page_no;
  end;
end;

-- host write, with hand-in, install and acknowledgment in one step

ruleset l: lpa_t; s: slot_t do
  rule "host write"
    mode = RUN & slots[s].state = HOST & log_room()
  ==>
  var
    old: entry_t;
  begin
    old := map[l];
    new_version(l);
    if old.kind = TAG then
      assert slots[old.slot].state = QUEUED | slots[old.slot].state = PROGRAM
        | slots[old.slot].state = COMMIT "tag of a slot that is not in flight";
      slots[s].old := slots[old.slot].old;
      slots[old.slot].superseded := true;
    else
      slots[s].old := old;
    end;
    slots[s].state := QUEUED;
    slots[s].lpa := l;
    slots[s].age := 0;
    slots[s].superseded := false;
    slots[s].pins := 0;
    set_tag(map[l], s);
    queue[queue_count] := s;
    queue_count := queue_count + 1;
    settle();
  end;
end;

-- host read lookup, then a buffer hit with a pin or a flash read

-- reads, trims and relocations run before the first stop only, and a read runs alone to
-- keep the state count within the time limit

ruleset l: lpa_t do
  rule "host read lookup"
    mode = RUN & mount = 0 & host_read.state = READ_IDLE & gc.state = GC_IDLE
    & map[l].kind != UNMAPPED
  ==>
  begin
    assert holds_current(map[l], l) "read lookup finds a stale version";
    host_read.lpa := l;
    host_read.age := 0;
    if map[l].kind = TAG then
      assert slots[map[l].slot].pins = 0 "second pin on a slot";
      slots[map[l].slot].pins := 1;
      host_read.state := READ_HIT;
      host_read.slot := map[l].slot;
    else
      host_read.state := READ_FLASH;
      host_read.sb := map[l].sb;
      host_read.unit := map[l].unit;
    end;
    settle();
  end;
end;

rule "buffer hit completion"
  mode = RUN & host_read.state = READ_HIT
==>
var
  s: slot_t;
begin
  s := host_read.slot;
  assert slots[s].state != HOST & slots[s].lpa = host_read.lpa
    & slots[s].age = host_read.age "buffer hit returns other data";
  assert slots[s].pins = 1 "buffer hit on an unpinned slot";
  cover "a pin holds a slot at the release gate" slots[s].state = DONE;
  slots[s].pins := 0;
  undefine host_read;
  host_read.state := READ_IDLE;
  release_gate(s);
  settle();
end;

rule "flash read"
  mode = RUN & host_read.state = READ_FLASH
==>
var
  b: sb_t;
begin
  b := host_read.sb;
  cover "an erase waits for a flash read" sbs[b].state = RELEASED;
  assert flash[b][host_read.unit].kind = DATA
    & flash[b][host_read.unit].lpa = host_read.lpa
    & flash[b][host_read.unit].age = host_read.age "flash read returns other data";
  undefine host_read;
  host_read.state := READ_IDLE;
  erase_test(b);
  settle();
end;

-- trim of one lpa, also of a tagged one

ruleset l: lpa_t do
  rule "trim"
    mode = RUN & mount = 0 & host_read.state = READ_IDLE & map[l].kind != UNMAPPED
    & stage_count < PAGE_RECORDS & log_room()
  ==>
  var
    old: entry_t;
    empty: entry_t;
  begin
    old := map[l];
    if old.kind = TAG then
      cover "trim of a tagged lpa" true;
      slots[old.slot].superseded := true;
      old := slots[old.slot].old;
    end;
    set_unmapped(empty);
    stage_delta(l, empty);
    set_unmapped(map[l]);
    if old.kind = PPA then
      valid_down(old.sb);
    end;
    new_version(l);
    trim_age[l] := 0;
    settle();
  end;
end;

-- stripe assembly

rule "stripe drops a superseded slot"
  mode = RUN & queue_count > 0 & slots[queue[0]].superseded
==>
var
  s: slot_t;
begin
  s := queue[0];
  queue_pop();
  cover "stripe drops a superseded slot" true;
  slots[s].state := DONE;
  release_gate(s);
  settle();
end;

ruleset b: sb_t do
  rule "stripe program"
    mode = RUN & queue_count > 0 & !slots[queue[0]].superseded & can_place(b)
  ==>
  var
    s: slot_t;
  begin
    s := queue[0];
    queue_pop();
    slots[s].state := PROGRAM;
    slots[s].sb := b;
    slots[s].unit := sbs[b].fill;
    place(b);
    settle();
  end;
end;

ruleset s: slot_t do
  rule "stripe program completion"
    (mode = RUN | mode = DUMP_PROGRAMS) & slots[s].state = PROGRAM
  ==>
  begin
    assert sbs[slots[s].sb].state = OPEN | sbs[slots[s].sb].state = CLOSED
      "program completion for a superblock that is released or free";
    assert flash[slots[s].sb][slots[s].unit].kind = ERASED "program of a written unit";
    flash[slots[s].sb][slots[s].unit].kind := DATA;
    flash[slots[s].sb][slots[s].unit].lpa := slots[s].lpa;
    flash[slots[s].sb][slots[s].unit].age := slots[s].age;
    slots[s].state := COMMIT;
    settle();
  end;

  -- the commit replaces the tag only while the map still holds it
  rule "commit"
    (mode = RUN | mode = DUMP_PROGRAMS) & slots[s].state = COMMIT
    & stage_count < PAGE_RECORDS
  ==>
  var
    l: lpa_t;
    b: sb_t;
  begin
    l := slots[s].lpa;
    b := slots[s].sb;
    if is_tag(map[l], s) then
      assert flash[b][slots[s].unit].age = 0 "commit installs a stale version";
      set_ppa(map[l], b, slots[s].unit);
      stage_delta(l, map[l]);
      valid_up(b);
      if slots[s].old.kind = PPA then
        valid_down(slots[s].old.sb);
      end;
    else
      cover "commit finds a newer value" true;
    end;
    slots[s].state := DONE;
    pending_down(b);
    release_gate(s);
    settle();
  end;
end;

-- gc relocation with conditional remap

ruleset v: sb_t; u: unit_t; d: sb_t do
  rule "gc relocation start"
    mode = RUN & mount = 0 & gc.state = GC_IDLE & host_read.state = READ_IDLE
    & sbs[v].state = CLOSED & sbs[v].valid > 0
    & flash[v][u].kind = DATA & is_ppa(map[flash[v][u].lpa], v, u)
    & v != d & can_place(d) & log_room()
  ==>
  begin
    gc.state := GC_PROGRAM;
    gc.lpa := flash[v][u].lpa;
    gc.age := flash[v][u].age;
    gc.from_sb := v;
    gc.from_unit := u;
    gc.to_sb := d;
    gc.to_unit := sbs[d].fill;
    sbs[v].pending := sbs[v].pending + 1;
    place(d);
    settle();
  end;
end;

rule "gc program completion"
  (mode = RUN | mode = DUMP_PROGRAMS) & gc.state = GC_PROGRAM
==>
begin
  assert sbs[gc.to_sb].state = OPEN | sbs[gc.to_sb].state = CLOSED
    "gc program completion for a superblock that is released or free";
  assert flash[gc.to_sb][gc.to_unit].kind = ERASED "program of a written unit";
  flash[gc.to_sb][gc.to_unit].kind := DATA;
  flash[gc.to_sb][gc.to_unit].lpa := gc.lpa;
  flash[gc.to_sb][gc.to_unit].age := gc.age;
  gc.state := GC_REMAP;
  settle();
end;

-- the remap applies only while the map still holds the old ppa
rule "gc remap"
  (mode = RUN | mode = DUMP_PROGRAMS) & gc.state = GC_REMAP & stage_count < PAGE_RECORDS
==>
var
  source: sb_t;
  target: sb_t;
begin
  source := gc.from_sb;
  target := gc.to_sb;
  if is_ppa(map[gc.lpa], source, gc.from_unit) then
    assert gc.age = 0 "remap installs a stale version";
    set_ppa(map[gc.lpa], target, gc.to_unit);
    stage_delta(gc.lpa, map[gc.lpa]);
    valid_up(target);
    valid_down(source);
  else
    cover "remap finds a newer value" true;
  end;
  undefine gc;
  gc.state := GC_IDLE;
  pending_down(source);
  pending_down(target);
  settle();
end;

-- a snapshot writes a tag as its slot's durable old value

rule "segment snapshot"
  (mode = RUN | (mode = MOUNT & log_slack(0) <= LOG_RESERVE)) & !stage_snapshot
  & log_slack(1) >= 1
==>
begin
  stage_snapshot := true;
  cover "a mount takes a snapshot before MOUNTED" mode = MOUNT;
  cover "a snapshot of a tagged lpa" exists l: lpa_t do map[l].kind = TAG end;
  for l: lpa_t do
    if !stage.touched[l] then
      stage.touched[l] := true;
      stage.value[l] := durable_value(l);
    end;
  end;
  settle();
end;

-- log pages

ruleset p: position_t do
  rule "log page program completion"
    (running() | mode = TEAR) & log[p].state = PROGRAMMING
  ==>
  begin
    log[p].state := GOOD;
    log_inflight := log_inflight - 1;
    if mode != TEAR then
      cover "a page completes ahead of an older one" log[p].page_no > durable_page_no + 1;
      advance_durable();
    end;
    settle();
  end;

  rule "log page torn"
    mode = TEAR & log[p].state = PROGRAMMING
  ==>
  begin
    log[p].state := TORN;
    log_inflight := log_inflight - 1;
    settle();
  end;
end;

-- power cut and dump

-- a cut with a dump is only the first stop
rule "power cut"
  mode = RUN & stops = 0 & stops < MAX_STOPS
==>
begin
  if host_read.state = READ_HIT then
    slots[host_read.slot].pins := 0;
  end;
  undefine host_read;
  host_read.state := READ_IDLE;
  clean := true;
  mode := DUMP_PROGRAMS;
  settle();
end;

rule "dump programs finished"
  mode = DUMP_PROGRAMS & gc.state = GC_IDLE
  & !(exists s: slot_t do slots[s].state = PROGRAM | slots[s].state = COMMIT end)
==>
begin
  mode := DUMP_SLOTS;
  settle();
end;

ruleset s: slot_t; d: sb_t do
  rule "dump slot program and commit"
    mode = DUMP_SLOTS & slots[s].state != HOST & is_tag(map[slots[s].lpa], s)
    & sbs[d].state = DUMP & stage_count < PAGE_RECORDS
  ==>
  var
    l: lpa_t;
    u: unit_t;
  begin
    l := slots[s].lpa;
    assert slots[s].state = QUEUED "live slot in an unexpected state";
    cover "a dump programs an acknowledged slot" true;
    assert sbs[d].fill < DUMP_UNITS "dump superblock full";
    u := sbs[d].fill;
    assert flash[d][u].kind = ERASED "program of a written unit";
    flash[d][u].kind := DATA;
    flash[d][u].lpa := l;
    flash[d][u].age := slots[s].age;
    sbs[d].fill := sbs[d].fill + 1;
    set_ppa(map[l], d, u);
    stage_delta(l, map[l]);
    valid_up(d);
    if slots[s].old.kind = PPA then
      valid_down(slots[s].old.sb);
    end;
    queue_remove(s);
    slots[s].state := DONE;
    settle();
  end;
end;

rule "dump slots finished"
  mode = DUMP_SLOTS & !(exists l: lpa_t do map[l].kind = TAG end)
==>
begin
  mode := DUMP_FLUSH;
  settle();
end;

rule "dump flush finished"
  mode = DUMP_FLUSH & stage_count = 0 & !stage_snapshot & log_inflight = 0
==>
begin
  mode := DUMP_COMMIT;
  settle();
end;

rule "dump log full"
  (mode = DUMP_PROGRAMS | mode = DUMP_SLOTS | mode = DUMP_FLUSH | mode = DUMP_COMMIT)
  & write_position = POSITIONS & (stage_count > 0 | stage_snapshot | mode = DUMP_COMMIT)
==>
begin
  error "log space exhausted during the dump";
end;

-- the summary shares the commit record's page and may be skipped
ruleset with_summary: boolean do
  rule "dump commit record"
    mode = DUMP_COMMIT & write_position < POSITIONS
  ==>
  begin
    assert next_page_no < MAX_PAGE_NO "page number range of the model exceeded";
    log[write_position].state := GOOD;
    log[write_position].page_no := next_page_no;
    log[write_position].mount := mount;
    clear_effect(log[write_position].effect);
    log[write_position].snapshot := false;
    log[write_position].commit := true;
    log[write_position].summary := with_summary;
    cover "a dump with a summary" with_summary;
    cover "a dump without a summary" !with_summary;
    if with_summary then
      for b: sb_t do
        log[write_position].counts[b] := sbs[b].valid;
      end;
    end;
    log[write_position].live := true;
    write_position := write_position + 1;
    next_page_no := next_page_no + 1;
    advance_durable();
    stop_durable_page_no := durable_page_no;
    stops := stops + 1;
    mode := OFF;
    settle();
  end;
end;

-- reset without a dump, after which programs in flight complete or tear

rule "reset without dump"
  (mode = RUN | mode = MOUNT) & stops < MAX_STOPS
==>
begin
  stop_durable_page_no := durable_page_no;
  clean := false;
  mode := TEAR;
  settle();
end;

ruleset s: slot_t do
  rule "stripe program lost"
    mode = TEAR & slots[s].state = PROGRAM
  ==>
  begin
    flash[slots[s].sb][slots[s].unit].kind := JUNK;
    slots[s].state := DONE;
    settle();
  end;
end;

rule "gc program lost"
  mode = TEAR & gc.state = GC_PROGRAM
==>
begin
  flash[gc.to_sb][gc.to_unit].kind := JUNK;
  undefine gc;
  gc.state := GC_IDLE;
  settle();
end;

rule "power off"
  mode = TEAR & log_inflight = 0 & gc.state != GC_PROGRAM
  & !(exists s: slot_t do slots[s].state = PROGRAM end)
==>
begin
  stops := stops + 1;
  mode := OFF;
  settle();
end;

-- mount

rule "mount and replay"
  mode = OFF
==>
begin
  recover();
  settle();
end;

-- the new dump superblock is not logged in the model, and a mount at the log reserve
-- takes snapshots first
ruleset b: sb_t do
  rule "dump superblock reserved"
    mode = MOUNT & sbs[b].state = FREE & !dump_sb_exists() & log_slack(0) > LOG_RESERVE
  ==>
  begin
    sbs[b].state := DUMP;
    sbs[b].slc := true;
    mode := RUN;
    settle();
  end;
end;

-- checks

function log_matches_map(): boolean;
var
  image: image_t;
begin
  replay_live(image, MAX_PAGE_NO, true);
  apply_effect(image, stage);
  for l: lpa_t do
    if !same_entry(image[l], durable_value(l)) then
      return false;
    end;
  end;
  return true;
end;

function durable_count(b: sb_t): valid_t;
var
  n: valid_t;
begin
  n := 0;
  for l: lpa_t do
    if in_sb(durable_value(l), b) then
      n := n + 1;
    end;
  end;
  return n;
end;

function pending_count(b: sb_t): pending_t;
var
  n: pending_t;
begin
  n := 0;
  for s: slot_t do
    if slots[s].state = PROGRAM | slots[s].state = COMMIT then
      if slots[s].sb = b then
        n := n + 1;
      end;
    end;
  end;
  if gc.state != GC_IDLE then
    if gc.to_sb = b | gc.from_sb = b then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "a released slot is referenced by nothing"
  forall s: slot_t do
    slots[s].state = HOST -> !slot_referenced(s)
  end;

invariant "the queue holds exactly the queued slots"
  running() ->
  forall s: slot_t do
    (slots[s].state = QUEUED) = in_queue(s)
  end;

invariant "a slot in flight has a durable old value"
  forall s: slot_t do
    slots[s].state != HOST -> slots[s].old.kind != TAG
  end;

invariant "the map holds every lpa's last acknowledged version"
  running() ->
  forall l: lpa_t do
    holds_current(map[l], l)
  end;

invariant "the map refers only to superblocks that hold data"
  running() ->
  forall l: lpa_t do
    map[l].kind = PPA ->
      (sbs[map[l].sb].state = OPEN | sbs[map[l].sb].state = CLOSED
       | sbs[map[l].sb].state = DUMP)
  end;

invariant "the log replays to the durable map"
  (running() & mode != MOUNT) -> log_matches_map();

invariant "valid counts count the durable map"
  running() ->
  forall b: sb_t do
    sbs[b].valid = durable_count(b)
  end;

invariant "pending counts count programs, commits and relocations outstanding"
  running() ->
  forall b: sb_t do
    sbs[b].pending = pending_count(b)
  end;

liveness "the block drains"
  mode = RUN & queue_count = 0 & gc.state = GC_IDLE & host_read.state = READ_IDLE
  & stage_count = 0 & log_inflight = 0
  & forall s: slot_t do slots[s].state = HOST end;
