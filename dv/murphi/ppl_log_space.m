const
  SEGMENTS: 2;
  DIES: 2;
  BLOCK_PAGES: 1;
  LSB_POSITIONS: DIES * BLOCK_PAGES;
  RATE: 1;
  MAX_STOPS: 2;
  REWRITES: 1;
  DUMP_PAGES: 1;
  MOUNT_PAGES: 1;
  STOP_PAGES: DUMP_PAGES + DIES + MOUNT_PAGES;
  SNAPSHOT_HOLD: DUMP_PAGES + MOUNT_PAGES + REWRITES + BLOCK_PAGES;
  FREEING_PAGES: (LSB_POSITIONS < SEGMENTS ? LSB_POSITIONS : SEGMENTS) + 1;
  -- the snapshot hold term is the lowest free count at which a snapshot still starts, with no
  -- page of lag because free pages are counted exactly
  LOG_RESERVE: FREEING_PAGES + SNAPSHOT_HOLD + 1 + MAX_STOPS * STOP_PAGES + REWRITES + BLOCK_PAGES;
  ROUND_PAGES: (SEGMENTS + 1) * (1 + RATE);
  LSBS: (ROUND_PAGES + LSB_POSITIONS + LOG_RESERVE + LSB_POSITIONS - 1) / LSB_POSITIONS;
  POSITIONS: LSBS * LSB_POSITIONS;
  MAX_PAGE_NO: 2 * POSITIONS;
  LOOKAHEAD: (MAX_STOPS + REWRITES) * DIES + 1;

type
  segment_t: 0..SEGMENTS-1;
  segment_count_t: 0..SEGMENTS;
  die_t: 0..DIES-1;
  lsb_t: 0..LSBS-1;
  lsb_count_t: 0..LSBS;
  position_t: 0..POSITIONS-1;
  position_count_t: 0..POSITIONS;
  page_no_t: 0..MAX_PAGE_NO;
  mount_t: 0..MAX_STOPS;

  kind_t: enum {RECORDS, SNAPSHOT, SUMMARY, COMMIT, EVENTS};
  content_t: record
    page_no: page_no_t;
    kind: kind_t;
    segment: segment_t;
  end;

  page_state_t: enum {EMPTY, PROGRAMMING, GOOD, FAILED, TORN, STALE};
  page_t: record
    state: page_state_t;
    mount: mount_t;
    content: content_t;
  end;

  lsb_state_t: enum {CLEAN, LIVE, STALE_LSB};
  lsb_entry_t: record
    state: lsb_state_t;
    bad: array [die_t] of boolean;
  end;

  mark_t: record
    page_no: page_no_t;
    position: position_t;
  end;

  -- what a mount finds from the page headers it replays
  view_t: record
    found: boolean;
    end_page_no: page_no_t;
    snapped: array [segment_t] of boolean;
    latest: array [segment_t] of mark_t;
    summary: mark_t;
    last_checkpoint: kind_t;
    last_segment: segment_t;
    used: array [position_t] of boolean;
  end;

  mode_t: enum {RUN, OFF, MOUNT};

var
  mode: mode_t;
  stops: 0..MAX_STOPS;
  mount: mount_t;
  failures: 0..REWRITES;

  log: array [position_t] of page_t;
  lsbs: array [lsb_t] of lsb_entry_t;
  write_position: position_count_t;
  next_page_no: page_no_t;
  durable_page_no: page_no_t;
  rewrite_pending: boolean;
  rewrite: content_t;

  -- round robin, with the summary ahead of segment 0
  summary_due: boolean;
  next_segment: segment_t;
  records: 0..RATE;

  -- replay start tracking
  snapped: array [segment_t] of boolean;
  latest: array [segment_t] of mark_t;
  summary: mark_t;

  -- the durable anchor is page 0 at anchor_position of log superblock 0
  anchor_position: position_t;
  anchor_format: boolean;

  events_issued: boolean;
  events_page_no: page_no_t;

  -- ghost state
  stop_durable_page_no: page_no_t;

-- positions

function lsb_of(p: position_count_t): lsb_t;
begin
  return p / LSB_POSITIONS;
end;

function die_of(p: position_t): die_t;
begin
  return p % DIES;
end;

function bad_position(p: position_t): boolean;
begin
  return lsbs[lsb_of(p)].bad[die_of(p)];
end;

function die_busy(d: die_t): boolean;
begin
  return exists p: position_t do log[p].state = PROGRAMMING & die_of(p) = d end;
end;

function writable(p: position_t): boolean;
begin
  if lsbs[lsb_of(p)].state = CLEAN then
    return true;
  end;
  return lsbs[lsb_of(p)].state = LIVE & write_position < POSITIONS
    & lsb_of(p) = lsb_of(write_position);
end;

-- good positions from the write position on, up to the first log superblock not yet erased
function free_pages(): position_count_t;
var
  n: position_count_t;
  blocked: boolean;
begin
  n := 0;
  blocked := false;
  for p: position_t do
    if p >= write_position & !blocked then
      if !writable(p) then
        blocked := true;
      elsif !bad_position(p) then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- the next good position, or POSITIONS when the log is full there
function next_position(): position_count_t;
begin
  for p: position_t do
    if p >= write_position then
      if !writable(p) then
        return POSITIONS;
      end;
      if !bad_position(p) then
        return p;
      end;
    end;
  end;
  return POSITIONS;
end;

function can_issue(): boolean;
var
  p: position_count_t;
begin
  p := next_position();
  if p = POSITIONS then
    return false;
  end;
  return !die_busy(die_of(p));
end;

function log_full(): boolean;
begin
  return next_position() = POSITIONS;
end;

procedure issue(c: content_t);
var
  p: position_count_t;
begin
  p := next_position();
  assert p < POSITIONS "log full";
  assert !die_busy(die_of(p)) "two log pages on one die";
  log[p].state := PROGRAMMING;
  log[p].mount := mount;
  log[p].content := c;
  lsbs[lsb_of(p)].state := LIVE;
  write_position := p + 1;
end;

procedure issue_new(k: kind_t; s: segment_t);
var
  c: content_t;
begin
  assert next_page_no < MAX_PAGE_NO "page number range of the model exceeded";
  undefine c;
  c.page_no := next_page_no;
  c.kind := k;
  if k = SNAPSHOT then
    c.segment := s;
  end;
  next_page_no := next_page_no + 1;
  issue(c);
end;

-- replay start

function first_round_pages(): segment_count_t;
var
  n: segment_count_t;
begin
  n := 0;
  for s: segment_t do
    if !snapped[s] then
      n := n + 1;
    end;
  end;
  return n;
end;

-- the older of the oldest latest snapshot and the newest summary, the format point for a
-- segment without a snapshot
function start(): mark_t;
var
  m: mark_t;
begin
  m := summary;
  for s: segment_t do
    if !snapped[s] then
      m.page_no := 0;
      m.position := anchor_position;
    elsif latest[s].page_no < m.page_no then
      m := latest[s];
    end;
  end;
  return m;
end;

function start_page(): page_no_t;
var
  m: mark_t;
begin
  m := start();
  return m.page_no;
end;

function start_position(): position_t;
var
  m: mark_t;
begin
  m := start();
  return m.position;
end;

-- a rewritten page lands after pages numbered later than itself, so the window begins at
-- the lowest position that holds a page at or after the start
function window_position(): position_t;
var
  first: page_no_t;
begin
  first := start_page();
  for p: position_t do
    if p >= anchor_position & (log[p].state = GOOD | log[p].state = PROGRAMMING) then
      if log[p].content.page_no >= first then
        return p;
      end;
    end;
  end;
  error "start page missing from the log";
  return anchor_position;
end;

function hold_log(): boolean;
begin
  return free_pages() <= LOG_RESERVE + first_round_pages();
end;

-- replay, as a mount does it, from the durable anchor: the next page number is taken from
-- the positions read so far and a lookahead of the pages in flight plus the rewrite limit

function replay(): view_t;
var
  v: view_t;
  expected: page_no_t;
  previous_mount: mount_t;
  chosen: position_count_t;
  read_to: position_count_t;
  frontier: position_count_t;
  ahead: 0..LOOKAHEAD;
  done: boolean;
begin
  undefine v;
  v.found := false;
  for s: segment_t do
    v.snapped[s] := false;
  end;
  for p: position_t do
    v.used[p] := false;
  end;
  v.last_checkpoint := SUMMARY;
  expected := 0;
  previous_mount := 0;
  read_to := anchor_position;
  done := false;
  while !done do
    -- read ahead
    frontier := read_to;
    ahead := 0;
    while ahead < LOOKAHEAD & frontier < POSITIONS do
      if !bad_position(frontier) then
        ahead := ahead + 1;
      end;
      frontier := frontier + 1;
    end;
    chosen := POSITIONS;
    for p: position_t do
      if p >= anchor_position & p < frontier & log[p].state = GOOD & !v.used[p] then
        if log[p].content.page_no = expected then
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
      done := true;
    elsif log[chosen].mount < previous_mount then
      cover "replay rejects a page of an older mount" true;
      done := true;
    else
      if expected = 0 then
        v.found := true;
      end;
      v.used[chosen] := true;
      previous_mount := log[chosen].mount;
      v.end_page_no := expected;
      switch log[chosen].content.kind
        case SNAPSHOT:
          v.snapped[log[chosen].content.segment] := true;
          v.latest[log[chosen].content.segment].page_no := expected;
          v.latest[log[chosen].content.segment].position := chosen;
          v.last_checkpoint := SNAPSHOT;
          v.last_segment := log[chosen].content.segment;
        case SUMMARY:
          v.summary.page_no := expected;
          v.summary.position := chosen;
          v.last_checkpoint := SUMMARY;
          undefine v.last_segment;
        else
      end;
      if chosen >= read_to then
        read_to := chosen + 1;
      end;
      if expected = MAX_PAGE_NO then
        done := true;
      else
        expected := expected + 1;
      end;
    end;
  end;
  return v;
end;

-- a mount from the durable anchor finds the start page, a summary, a snapshot of every
-- segment unless the anchor is the format's, and every durable page
function recovers(v: view_t; durable: page_no_t): boolean;
begin
  if !v.found | v.end_page_no < durable | isundefined(v.summary.page_no) then
    return false;
  end;
  return anchor_format | forall s: segment_t do v.snapped[s] end;
end;

function view_start(v: view_t): page_no_t;
var
  m: page_no_t;
begin
  m := v.summary.page_no;
  for s: segment_t do
    if !v.snapped[s] then
      m := 0;
    elsif v.latest[s].page_no < m then
      m := v.latest[s].page_no;
    end;
  end;
  return m;
end;

-- durable page number and the marks it carries

procedure advance_durable();
var
  found: boolean;
begin
  found := true;
  while found do
    found := false;
    for p: position_t do
      if !found & log[p].state = GOOD & log[p].mount = mount then
        if log[p].content.page_no = durable_page_no + 1 then
          found := true;
          durable_page_no := durable_page_no + 1;
          switch log[p].content.kind
            case SNAPSHOT:
              snapped[log[p].content.segment] := true;
              latest[log[p].content.segment].page_no := durable_page_no;
              latest[log[p].content.segment].position := p;
            case SUMMARY:
              summary.page_no := durable_page_no;
              summary.position := p;
            else
          end;
        end;
      end;
    end;
  end;
end;

-- the anchor lands: log superblock 0 becomes the anchor's and page 0 its start page

procedure shift_mark(var m: mark_t; base: page_no_t; offset: position_count_t);
begin
  assert m.page_no >= base & m.position >= offset "mark older than the anchor";
  m.page_no := m.page_no - base;
  m.position := m.position - offset;
end;

procedure anchor_lands(anchor_next: mark_t);
var
  base: page_no_t;
  k: lsb_count_t;
  offset: position_count_t;
  old_log: array [position_t] of page_t;
  old_lsbs: array [lsb_t] of lsb_entry_t;
begin
  base := anchor_next.page_no;
  k := lsb_of(anchor_next.position);
  offset := k * LSB_POSITIONS;
  old_log := log;
  old_lsbs := lsbs;
  for l: lsb_t do
    if l + k < LSBS then
      lsbs[l] := old_lsbs[l + k];
    else
      lsbs[l] := old_lsbs[l + k - LSBS];
      if lsbs[l].state = LIVE then
        lsbs[l].state := STALE_LSB;
      end;
    end;
  end;
  for p: position_t do
    if p + offset < POSITIONS then
      log[p] := old_log[p + offset];
    else
      log[p] := old_log[p + offset - POSITIONS];
    end;
    if log[p].state = PROGRAMMING | log[p].state = GOOD then
      if p + offset >= POSITIONS | log[p].content.page_no < base then
        assert log[p].state = GOOD "page in flight behind the anchor";
        undefine log[p];
        log[p].state := STALE;
      else
        log[p].content.page_no := log[p].content.page_no - base;
      end;
    elsif log[p].state = FAILED | log[p].state = TORN then
      if p + offset >= POSITIONS then
        undefine log[p];
        log[p].state := STALE;
      end;
    end;
  end;
  assert write_position >= offset "writer behind the anchor";
  write_position := write_position - offset;
  assert next_page_no >= base & durable_page_no >= base "anchor beyond the log";
  next_page_no := next_page_no - base;
  durable_page_no := durable_page_no - base;
  if rewrite_pending then
    assert rewrite.page_no >= base "rewrite older than the anchor";
    rewrite.page_no := rewrite.page_no - base;
  end;
  if events_issued then
    if events_page_no >= base then
      events_page_no := events_page_no - base;
    else
      events_page_no := 0;
    end;
  end;
  for s: segment_t do
    if snapped[s] then
      shift_mark(latest[s], base, offset);
    end;
  end;
  shift_mark(summary, base, offset);
  if !isundefined(stop_durable_page_no) then
    assert stop_durable_page_no >= base "anchor beyond the durable log of the stop";
    stop_durable_page_no := stop_durable_page_no - base;
  end;
  anchor_position := anchor_next.position - offset;
  anchor_format := false;

  -- nothing before the anchor is read again, so those positions are all made stale
  for p: position_t do
    if p < anchor_position then
      undefine log[p];
      log[p].state := STALE;
    end;
  end;
end;

-- checkpoint order

procedure issue_checkpoint();
begin
  if summary_due then
    issue_new(SUMMARY, 0);
    summary_due := false;
  else
    issue_new(SNAPSHOT, next_segment);
    if next_segment = SEGMENTS - 1 then
      next_segment := 0;
      summary_due := true;
    else
      next_segment := next_segment + 1;
    end;
  end;
  records := 0;
end;

function writer_on(): boolean;
begin
  return mode = RUN | mode = MOUNT;
end;

-- recovery

procedure recover();
var
  v: view_t;
  last: position_count_t;
begin
  v := replay();
  assert v.found "anchor start page lost";
  assert !isundefined(v.summary.page_no) "no summary in the replay window";
  assert anchor_format | forall s: segment_t do v.snapped[s] end
    "segment without a snapshot in the replay window";
  assert v.end_page_no >= stop_durable_page_no "recovery lost durable pages";

  -- a page that replay passed over is never accepted later, since a page of this mount
  -- outranks it, so only its number and mount are kept
  for p: position_t do
    if p >= anchor_position & log[p].state = GOOD & !v.used[p] then
      log[p].content.kind := EVENTS;
      undefine log[p].content.segment;
    end;
  end;
  cover "a mount replays past a snapshot that the anchor does not know"
    !anchor_format & view_start(v) > 0;

  assert mount < MAX_STOPS "mount range of the model exceeded";
  mount := mount + 1;
  undefine stop_durable_page_no;

  -- the tracker is fed from the replayed headers
  snapped := v.snapped;
  for s: segment_t do
    if snapped[s] then
      latest[s] := v.latest[s];
    else
      undefine latest[s];
    end;
  end;
  summary := v.summary;
  next_page_no := v.end_page_no + 1;
  durable_page_no := v.end_page_no;

  -- round robin goes on after the last replayed checkpoint page
  if v.last_checkpoint = SUMMARY then
    summary_due := false;
    next_segment := 0;
  elsif v.last_segment = SEGMENTS - 1 then
    summary_due := true;
    next_segment := 0;
  else
    summary_due := false;
    next_segment := v.last_segment + 1;
  end;
  records := RATE;

  -- the writer goes on after every page in the log
  last := 0;
  for p: position_t do
    if lsbs[lsb_of(p)].state = LIVE & log[p].state != EMPTY then
      last := p + 1;
    end;
  end;
  write_position := last;
  rewrite_pending := false;
  undefine rewrite;
  events_issued := false;
  undefine events_page_no;
  mode := MOUNT;
end;

-- format

startstate "format"
begin
  mode := RUN;
  stops := 0;
  mount := 0;
  failures := 0;
  for p: position_t do
    undefine log[p];
    log[p].state := EMPTY;
  end;
  for l: lsb_t do
    lsbs[l].state := CLEAN;
    for d: die_t do
      lsbs[l].bad[d] := false;
    end;
  end;
  log[0].state := GOOD;
  log[0].mount := 0;
  undefine log[0].content;
  log[0].content.page_no := 0;
  log[0].content.kind := SUMMARY;
  lsbs[0].state := LIVE;
  write_position := 1;
  next_page_no := 1;
  durable_page_no := 0;
  rewrite_pending := false;
  undefine rewrite;
  summary_due := false;
  next_segment := 0;
  records := 0;
  for s: segment_t do
    snapped[s] := false;
  end;
  undefine latest;
  summary.page_no := 0;
  summary.position := 0;
  anchor_position := 0;
  anchor_format := true;
  events_issued := false;
  undefine events_page_no;
  undefine stop_durable_page_no;
end;

-- writer

rule "rewrite of a failed page"
  writer_on() & rewrite_pending & can_issue()
==>
begin
  issue(rewrite);
  rewrite_pending := false;
  undefine rewrite;
end;

-- records are written before the first stop only, to keep the state count within the limit
rule "record page"
  mode = RUN & stops = 0 & !rewrite_pending & records < RATE & !hold_log() & can_issue()
==>
begin
  issue_new(RECORDS, 0);
  records := records + 1;
end;

-- due at the rate, and back to back while intake is held
rule "checkpoint page"
  ((mode = RUN & (records = RATE | hold_log())) | (mode = MOUNT & events_issued & hold_log()))
  & !rewrite_pending & free_pages() > SNAPSHOT_HOLD & can_issue()
==>
begin
  cover "a snapshot at the log reserve" hold_log() & !summary_due;
  cover "a mount takes a snapshot before MOUNTED" mode = MOUNT & !summary_due;
  issue_checkpoint();
end;

rule "mount events page"
  mode = MOUNT & !events_issued & !rewrite_pending & can_issue()
==>
begin
  issue_new(EVENTS, 0);
  events_issued := true;
  events_page_no := next_page_no - 1;
end;

rule "mounted"
  mode = MOUNT & events_issued & durable_page_no >= events_page_no & !hold_log()
==>
begin
  cover "a mount at the log reserve sets MOUNTED" free_pages() <= LOG_RESERVE + 2;
  undefine events_page_no;
  events_issued := false;
  mode := RUN;
end;

ruleset p: position_t do
  rule "log page program completion"
    writer_on() & log[p].state = PROGRAMMING
  ==>
  begin
    log[p].state := GOOD;
    cover "a page completes ahead of an older one"
      log[p].content.page_no > durable_page_no + 1;
    advance_durable();
  end;

  -- a failed page marks its die bad in this log superblock, which also stands for a failure
  -- that loses no further position; failures come before the first stop only, to keep the
  -- state count within the limit
  rule "log page program failure"
    writer_on() & stops = 0 & log[p].state = PROGRAMMING & !rewrite_pending
    & failures < REWRITES
  ==>
  begin
    failures := failures + 1;
    lsbs[lsb_of(p)].bad[die_of(p)] := true;
    rewrite_pending := true;
    rewrite := log[p].content;
    undefine log[p].content;
    undefine log[p].mount;
    log[p].state := FAILED;
  end;

end;

-- anchors and log superblock erases

-- the erase follows the anchor at once; a stop between them leaves the same log as a stop
-- just before the anchor, whose mount writes that anchor again
procedure erase(l: lsb_t);
var
  v: view_t;
begin
  v := replay();
  assert !exists p: position_t do lsb_of(p) = l & v.used[p] end
    "erase of a log superblock that replay from the durable anchor needs";
  for p: position_t do
    if lsb_of(p) = l then
      undefine log[p];
      log[p].state := EMPTY;
    end;
  end;
  lsbs[l].state := CLEAN;

  -- the die stays bad in the design, but the model forgets it here to keep the state count
  -- within the limit
  for d: die_t do
    lsbs[l].bad[d] := false;
  end;
end;


-- an anchor lost at a stop is the same as one not yet written, so it lands in one step
rule "anchor"
  (mode = RUN | mode = MOUNT) & lsb_of(window_position()) != 0
==>
var
  next: mark_t;
begin
  next.page_no := start_page();
  next.position := window_position();
  anchor_lands(next);
  for l: lsb_t do
    if lsbs[l].state = STALE_LSB then
      erase(l);
    end;
  end;
end;

-- stops

procedure power_off();
begin
  stops := stops + 1;

  -- no failure follows the first stop, so the count is made equal in every state after it
  failures := REWRITES;
  rewrite_pending := false;
  undefine rewrite;
  undefine latest;
  undefine summary;
  undefine snapped;
  undefine summary_due;
  undefine next_segment;
  undefine records;
  undefine next_page_no;
  undefine durable_page_no;
  undefine write_position;
  events_issued := false;
  undefine events_page_no;
  mode := OFF;
end;

-- a cut runs the dump: the pages in flight complete, a failed page is rewritten and the
-- commit page goes last
-- the first stop comes only while intake is held, to keep the state count within the limit
rule "power cut with dump"
  mode = RUN & stops < MAX_STOPS & (stops > 0 | hold_log())
==>
begin
  for p: position_t do
    if log[p].state = PROGRAMMING then
      log[p].state := GOOD;
    end;
  end;
  if rewrite_pending then
    if log_full() then
      error "log full during the dump";
    end;
    issue(rewrite);
    rewrite_pending := false;
    undefine rewrite;
  end;
  if log_full() then
    error "log full during the dump";
  end;
  issue_new(COMMIT, 0);
  for p: position_t do
    if log[p].state = PROGRAMMING then
      log[p].state := GOOD;
    end;
  end;
  advance_durable();
  assert durable_page_no + 1 = next_page_no "dump ends with pages not durable";
  stop_durable_page_no := durable_page_no;
  power_off();
end;

-- a stop without a dump, also before MOUNTED, completes or tears each page in flight
ruleset tear_even: boolean; tear_odd: boolean do
  rule "stop without dump"
    (mode = RUN | mode = MOUNT) & stops < MAX_STOPS & (stops > 0 | hold_log())
    & (tear_even -> die_busy(0)) & (tear_odd -> die_busy(1))
  ==>
  begin
    stop_durable_page_no := durable_page_no;
    for p: position_t do
      if log[p].state = PROGRAMMING then
        if (die_of(p) = 0 & tear_even) | (die_of(p) = 1 & tear_odd) then
          undefine log[p].content;
          undefine log[p].mount;
          log[p].state := TORN;
        else
          log[p].state := GOOD;
        end;
      end;
    end;
    power_off();
  end;
end;

rule "log full"
  (mode = RUN | mode = MOUNT) & log_full() & (rewrite_pending | (mode = MOUNT & !events_issued))
  & lsb_of(window_position()) = 0
==>
begin
  error "log full with a page still to write";
end;

rule "mount"
  mode = OFF
==>
begin
  recover();
end;

-- checks

-- durable checkpoint and record pages that replay reads from the start on; pages numbered
-- beyond the durable page are covered by the reserve
function window_pages(v: view_t): position_count_t;
var
  n: position_count_t;
  first: page_no_t;
begin
  n := 0;
  first := start_page();
  for p: position_t do
    if v.used[p] then
      if log[p].content.page_no >= first & log[p].content.page_no <= durable_page_no
         & (log[p].content.kind = RECORDS
         | log[p].content.kind = SNAPSHOT | log[p].content.kind = SUMMARY) then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- one replay per state serves every check on it
function log_checks(): boolean;
var
  v: view_t;
  first: page_no_t;
begin
  v := replay();
  first := start_page();
  assert recovers(v, durable_page_no) "a mount from the durable anchor loses a durable page or a checkpoint";
  assert view_start(v) = first "the mount finds another replay start from the headers";
  assert first <= summary.page_no
    & forall s: segment_t do snapped[s] -> first <= latest[s].page_no end
    "the replay start passes a snapshot or summary that replay needs";
  assert window_pages(v) <= ROUND_PAGES + LSB_POSITIONS
    "the window holds more than one round and one log superblock of checkpoints and records";
  return true;
end;

invariant "the log recovers from the durable anchor at every step"
  (mode = RUN | mode = MOUNT) -> log_checks();

liveness "the block mounts with free pages above the reserve"
  mode = RUN & !hold_log();
