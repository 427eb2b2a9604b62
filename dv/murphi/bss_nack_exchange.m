const
  NWRITES: 3;
  NSLICES: 2;
  MEM: 2;                               -- memory channel index
  NONE: NWRITES;                        -- no predecessor
  CREDIT_LIMIT: 2;                      -- stash credits per slice for the partition
  READS: false;                         -- hinted reads of the partition
  NREADS: 2;
  HINT_SLOTS: 1;

type
  write_index: 0..NWRITES-1;
  write_ref: 0..NWRITES;
  channel: 0..MEM;
  slice_index: 0..NSLICES-1;
  axi_id: 0..1;
  line_addr: 0..1;
  epoch: 0..1;
  count: 0..NWRITES;
  read_index: 0..NREADS-1;
  read_count: 0..NREADS;
  slot_count: 0..HINT_SLOTS;

  write_state: enum {W_IDLE, W_ACCEPTED, W_PARKED, W_LISTED, W_STAGED, W_ISSUED, W_RETIRED};

  write_entry: record
    state: write_state;
    id: axi_id;
    line: line_addr;
    epoch: epoch;
    dest: channel;
    id_pred: write_ref;
    line_pred: write_ref;
    pred_left: boolean;                 -- a predecessor left this list after we joined
    blocked: boolean;                   -- shrink redirect pending
  end;

  write_queue: record
    fill: count;
    slot: array [write_index] of write_index;
  end;

  request: record
    write: write_index;
    restart: boolean;
  end;

  request_queue: record
    fill: count;
    slot: array [write_index] of request;
  end;

  response: record
    write: write_index;
    nack: boolean;
  end;

  response_queue: record
    fill: count;
    slot: array [write_index] of response;
  end;

  slice_port: record
    staged: boolean;
    stage: request;
    need_restart: boolean;
    outstanding: write_queue;
  end;

  read_state: enum {R_IDLE, R_CLASSIFY, R_DECIDED, R_GATED, R_TABLE, R_DONE};

  -- R_CLASSIFY is C0 to C4, R_DECIDED the decision on its way back to the gate, R_GATED
  -- the decision in the gate, R_TABLE from leaving the gate to the last R beat
  read_entry: record
    state: read_state;
    epoch: epoch;                       -- from C0
    hint: boolean;
    old_mask: boolean;                  -- hint carries the mask before the shrink
    slot: boolean;                      -- holds a hint slot
    marked: boolean;                    -- slot marked by a shrinking commit
  end;

  slice_model: record
    requests: request_queue;
    window: boolean;                    -- go-back-N window open
    responses: response_queue;
    credits_held: count;
  end;

var
  writes: array [write_index] of write_entry;
  accepted: count;
  lists: array [channel] of write_queue;
  ports: array [slice_index] of slice_port;
  slices: array [slice_index] of slice_model;
  credits_used: array [slice_index] of count;
  memory_requests: write_queue;
  memory_responses: write_queue;
  memory_outstanding: write_queue;
  committed: boolean;
  shrink: boolean;
  drained: array [channel] of boolean;  -- NACK drain of a slice port, never memory
  late_drain_seen: boolean;             -- a stash was decided for a drained port
  in_flight: array [epoch] of count;
  landed: array [write_index] of boolean;
  shadow_written: boolean;
  reads: array [read_index] of read_entry;
  reads_accepted: read_count;
  slots_used: slot_count;
  ways_reused: boolean;                 -- software gave the taken ways to another partition
  hint_dropped: boolean;                -- checker only, for the covers
  hint_cleared: boolean;
  hint_cleared_on_way: boolean;

-- QUEUE HELPERS

procedure push(var queue: write_queue; w: write_index);
begin
  assert queue.fill < NWRITES "write queue overflow";
  queue.slot[queue.fill] := w;
  queue.fill := queue.fill + 1;
end;

procedure pop(var queue: write_queue);
begin
  for i: write_index do
    if i + 1 < queue.fill then
      queue.slot[i] := queue.slot[i + 1];
    end;
  end;
  queue.fill := queue.fill - 1;
  undefine queue.slot[queue.fill];
end;

function head(queue: write_queue): write_index;
begin
  return queue.slot[0];
end;

-- ORDERING STATE

function is_stash(w: write_index): boolean;
begin
  return writes[w].dest != MEM;
end;

-- An old-epoch AR holds the lock from C0 until its decision.
function reads_classifying(): boolean;
begin
  return exists r: read_index do reads[r].state = R_CLASSIFY & reads[r].epoch = 0 endexists;
end;

function locked(): boolean;
begin
  return committed & (in_flight[0] > 0 | reads_classifying());
end;

function hint_drain(): boolean;
begin
  return exists r: read_index do
    reads[r].state = R_TABLE & reads[r].marked
  endexists;
end;

function old_epoch(w: write_index): boolean;
begin
  return committed & writes[w].epoch = 0;
end;

function pred_ok(p: write_ref; c: channel): boolean;
begin
  if p = NONE then
    return true;
  end;
  return writes[p].dest = c
       & (writes[p].state = W_LISTED | writes[p].state = W_STAGED | writes[p].state = W_ISSUED);
end;

function can_join(w: write_index): boolean;
begin
  return pred_ok(writes[w].id_pred, writes[w].dest)
       & pred_ok(writes[w].line_pred, writes[w].dest);
end;

procedure mark_left(p: write_index);
begin
  for w: write_index do
    if writes[w].state = W_LISTED & (writes[w].id_pred = p | writes[w].line_pred = p) then
      writes[w].pred_left := true;
    end;
  end;
end;

procedure join_or_park(w: write_index);
begin
  if can_join(w) then
    writes[w].state := W_LISTED;
    writes[w].pred_left := false;
    push(lists[writes[w].dest], w);
  else
    writes[w].state := W_PARKED;
    writes[w].pred_left := false;
  end;
end;

procedure to_memory(w: write_index);
begin
  assert is_stash(w) "memory write converted twice";
  assert credits_used[writes[w].dest] > 0 "credit underflow on redirect";
  credits_used[writes[w].dest] := credits_used[writes[w].dest] - 1;
  writes[w].dest := MEM;
  writes[w].blocked := false;
end;

function bound_elsewhere(p: write_ref; c: channel): boolean;
begin
  return p != NONE & writes[p].dest != c;
end;

-- The drain takes only stashes that wait on another channel. One whose predecessors are
-- all bound for its own slice stays parked, even behind a parked predecessor.
function drains(w: write_index): boolean;
begin
  return old_epoch(w) & locked()
       & (bound_elsewhere(writes[w].id_pred, writes[w].dest)
          | bound_elsewhere(writes[w].line_pred, writes[w].dest));
end;

-- A NACK while locked drains its port: every old-epoch stash bound for it and not yet
-- issued is redirected, also one decided for it later.
function nack_drained(w: write_index): boolean;
begin
  return old_epoch(w) & locked() & drained[writes[w].dest];
end;

function redirects(w: write_index): boolean;
begin
  return writes[w].blocked | drains(w) | nack_drained(w);
end;

-- LANDING AND RETIREMENT

procedure land(w: write_index);
begin
  assert !landed[w] "write landed twice";
  for v: write_index do
    if v < w & !landed[v] then
      assert writes[v].id != writes[w].id "AXI ID order broken";
      assert writes[v].line != writes[w].line "line order broken";
    end;
  end;
  landed[w] := true;
end;

procedure release_drains();
begin
  if !locked() then
    for c: channel do
      drained[c] := false;
    end;
  end;
end;

procedure retire(w: write_index);
begin
  assert landed[w] "retired before landing";
  in_flight[writes[w].epoch] := in_flight[writes[w].epoch] - 1;
  for v: write_index do
    if writes[v].state != W_IDLE & writes[v].state != W_RETIRED then
      if writes[v].id_pred = w then
        writes[v].id_pred := NONE;
      end;
      if writes[v].line_pred = w then
        writes[v].line_pred := NONE;
      end;
    end;
  end;
  writes[w].state := W_RETIRED;
  release_drains();
  undefine writes[w].id;
  undefine writes[w].line;
  undefine writes[w].epoch;
  undefine writes[w].dest;
  undefine writes[w].id_pred;
  undefine writes[w].line_pred;
  undefine writes[w].pred_left;
  undefine writes[w].blocked;
end;

-- INITIAL STATE

startstate
begin
  for w: write_index do
    undefine writes[w];
    writes[w].state := W_IDLE;
    landed[w] := false;
  end;
  accepted := 0;
  for c: channel do
    undefine lists[c];
    lists[c].fill := 0;
  end;
  for s: slice_index do
    undefine ports[s];
    ports[s].staged := false;
    ports[s].need_restart := false;
    ports[s].outstanding.fill := 0;
    undefine slices[s];
    slices[s].requests.fill := 0;
    slices[s].window := false;
    slices[s].responses.fill := 0;
    slices[s].credits_held := 0;
    credits_used[s] := 0;
  end;
  undefine memory_requests;
  memory_requests.fill := 0;
  undefine memory_responses;
  memory_responses.fill := 0;
  undefine memory_outstanding;
  memory_outstanding.fill := 0;
  committed := false;
  shrink := false;
  for c: channel do
    drained[c] := false;
  end;
  late_drain_seen := false;
  in_flight[0] := 0;
  in_flight[1] := 0;
  shadow_written := false;
  for r: read_index do
    undefine reads[r];
    reads[r].state := R_IDLE;
  end;
  reads_accepted := 0;
  slots_used := 0;
  ways_reused := false;
  hint_dropped := false;
  hint_cleared := false;
  hint_cleared_on_way := false;
end;

-- INGRESS

ruleset id: axi_id; line: line_addr do
  rule "accept write"
    accepted < NWRITES
  ==>
  var w: write_index;
  begin
    w := accepted;
    writes[w].state := W_ACCEPTED;
    writes[w].id := id;
    writes[w].line := line;
    writes[w].epoch := committed ? 1 : 0;
    writes[w].id_pred := NONE;
    writes[w].line_pred := NONE;
    writes[w].pred_left := false;
    writes[w].blocked := false;
    for v: write_index do
      if v < w & writes[v].state != W_RETIRED then
        if writes[v].id = id then
          writes[w].id_pred := v;
        end;
        if writes[v].line = line then
          writes[w].line_pred := v;
        end;
      end;
    end;
    in_flight[writes[w].epoch] := in_flight[writes[w].epoch] + 1;
    accepted := accepted + 1;
  end;
end;

-- DECISION

ruleset target: channel do
  rule "decide"
    exists w: write_index do writes[w].state = W_ACCEPTED endexists
  ==>
  var w: write_index;
  begin
    w := 0;
    while writes[w].state != W_ACCEPTED do
      w := w + 1;
    end;
    writes[w].dest := target;
    if target != MEM then
      if old_epoch(w) & shrink then
        writes[w].dest := MEM;
      elsif credits_used[target] = CREDIT_LIMIT then
        writes[w].dest := MEM;
      else
        credits_used[target] := credits_used[target] + 1;
        if old_epoch(w) & locked() & drained[target] then
          late_drain_seen := true;
        end;
      end;
    end;
    join_or_park(w);
  end;
end;

-- TRACKER LISTS

rule "unpark"
  exists w: write_index do writes[w].state = W_PARKED & can_join(w) endexists
==>
begin
  for w: write_index do
    if writes[w].state = W_PARKED & can_join(w) then
      join_or_park(w);
    end;
  end;
end;

ruleset c: channel do
  rule "head goes back to parking"
    lists[c].fill > 0 & writes[head(lists[c])].pred_left
  ==>
  var w: write_index;
  begin
    w := head(lists[c]);
    pop(lists[c]);
    mark_left(w);
    join_or_park(w);
  end;
end;

-- Shrink, drain and NACK drain redirects of parked stashes, applied only while the stash
-- still qualifies
ruleset w: write_index do
  rule "redirect parked stash"
    writes[w].state = W_PARKED & is_stash(w) & redirects(w)
  ==>
  begin
    to_memory(w);
    join_or_park(w);
  end;
end;

ruleset s: slice_index do
  -- The design sends a blocked head back to parking and redirects it from there. Nothing
  -- else can move it in between, so the model does both in one step.
  rule "redirect blocked head"
    lists[s].fill > 0
    & (writes[head(lists[s])].blocked | nack_drained(head(lists[s])))
    & !writes[head(lists[s])].pred_left
  ==>
  var w: write_index;
  begin
    w := head(lists[s]);
    pop(lists[s]);
    mark_left(w);
    to_memory(w);
    join_or_park(w);
  end;
end;

-- SLICE PORTS

ruleset s: slice_index do
  rule "pick slice head"
    lists[s].fill > 0
    & !writes[head(lists[s])].pred_left
    & !writes[head(lists[s])].blocked
    & !nack_drained(head(lists[s]))
    & !ports[s].staged
    & (!ports[s].need_restart | ports[s].outstanding.fill = 0)
  ==>
  var w: write_index;
  begin
    w := head(lists[s]);
    assert !(old_epoch(w) & shrink) "old-epoch stash issued after a shrink";
    pop(lists[s]);
    writes[w].state := W_STAGED;
    ports[s].staged := true;
    ports[s].stage.write := w;
    ports[s].stage.restart := ports[s].need_restart;
    ports[s].need_restart := false;
  end;

  rule "send slice request"
    ports[s].staged
  ==>
  var w: write_index;
  begin
    w := ports[s].stage.write;
    assert slices[s].requests.fill < NWRITES "slice request overflow";
    slices[s].requests.slot[slices[s].requests.fill] := ports[s].stage;
    slices[s].requests.fill := slices[s].requests.fill + 1;
    push(ports[s].outstanding, w);
    writes[w].state := W_ISSUED;
    ports[s].staged := false;
    undefine ports[s].stage;
  end;
end;

-- SLICES

ruleset s: slice_index; nack: boolean do
  rule "slice answers"
    slices[s].requests.fill > 0
    & (nack | !slices[s].window | slices[s].requests.slot[0].restart)
  ==>
  var r: request;
  begin
    r := slices[s].requests.slot[0];
    for i: write_index do
      if i + 1 < slices[s].requests.fill then
        slices[s].requests.slot[i] := slices[s].requests.slot[i + 1];
      end;
    end;
    slices[s].requests.fill := slices[s].requests.fill - 1;
    undefine slices[s].requests.slot[slices[s].requests.fill];

    if r.restart then
      slices[s].window := false;
    end;
    if nack then
      slices[s].window := true;
    else
      land(r.write);
      slices[s].credits_held := slices[s].credits_held + 1;
    end;

    assert slices[s].responses.fill < NWRITES "slice response overflow";
    slices[s].responses.slot[slices[s].responses.fill].write := r.write;
    slices[s].responses.slot[slices[s].responses.fill].nack := nack;
    slices[s].responses.fill := slices[s].responses.fill + 1;
  end;
end;

ruleset s: slice_index do
  rule "slice returns credit"
    slices[s].credits_held > 0
  ==>
  begin
    slices[s].credits_held := slices[s].credits_held - 1;
    if credits_used[s] = 0 then
      error "credit return to a zero count";
    end;
    credits_used[s] := credits_used[s] - 1;
  end;

  rule "response reaches tracker"
    slices[s].responses.fill > 0
  ==>
  var r: response;
  begin
    r := slices[s].responses.slot[0];
    for i: write_index do
      if i + 1 < slices[s].responses.fill then
        slices[s].responses.slot[i] := slices[s].responses.slot[i + 1];
      end;
    end;
    slices[s].responses.fill := slices[s].responses.fill - 1;
    undefine slices[s].responses.slot[slices[s].responses.fill];

    if ports[s].outstanding.fill = 0 then
      error "slice response with nothing outstanding";
    end;
    if head(ports[s].outstanding) != r.write then
      error "slice response out of order";
    end;
    if writes[r.write].state != W_ISSUED | writes[r.write].dest != s then
      error "slice response for a write not issued there";
    end;
    pop(ports[s].outstanding);

    if r.nack then
      if locked() then
        drained[s] := true;
      end;
      ports[s].need_restart := true;
      mark_left(r.write);
      to_memory(r.write);
      join_or_park(r.write);
    else
      retire(r.write);
    end;
  end;
end;

-- MEMORY

rule "issue memory write"
  lists[MEM].fill > 0 & !writes[head(lists[MEM])].pred_left
==>
var w: write_index;
begin
  w := head(lists[MEM]);
  pop(lists[MEM]);
  writes[w].state := W_ISSUED;
  push(memory_requests, w);
  push(memory_outstanding, w);
end;

rule "memory completes write"
  memory_requests.fill > 0
==>
var w: write_index;
begin
  w := head(memory_requests);
  pop(memory_requests);
  land(w);
  push(memory_responses, w);
end;

rule "B reaches tracker"
  memory_responses.fill > 0
==>
var w: write_index;
begin
  w := head(memory_responses);
  pop(memory_responses);
  if memory_outstanding.fill = 0 then
    error "B with nothing outstanding";
  end;
  if head(memory_outstanding) != w | writes[w].state != W_ISSUED | writes[w].dest != MEM then
    error "B out of order";
  end;
  pop(memory_outstanding);
  retire(w);
end;

-- RECONFIGURATION

ruleset shrinks: boolean do
  rule "commit"
    !committed
  ==>
  begin
    committed := true;
    shrink := shrinks;
    for w: write_index do
      if (writes[w].state = W_LISTED | writes[w].state = W_PARKED) & is_stash(w) & shrinks then
        writes[w].blocked := true;
      end;
    end;

    -- Hints still in a gate are cleared, including a decision on its way there, and
    -- slots of reads that have left are marked.
    if shrinks then
      for r: read_index do
        if reads[r].state = R_DECIDED | reads[r].state = R_GATED then
          hint_cleared := hint_cleared | reads[r].state = R_GATED & reads[r].hint;
          hint_cleared_on_way := hint_cleared_on_way | reads[r].state = R_DECIDED & reads[r].hint;
          reads[r].hint := false;
          reads[r].old_mask := false;
        elsif reads[r].state = R_TABLE then
          if reads[r].slot then
            reads[r].marked := true;
          end;
        end;
      end;
    end;
  end;
end;

rule "software writes the shadow bank"
  committed & !locked() & !shadow_written
==>
begin
  for w: write_index do
    if writes[w].state != W_IDLE & writes[w].state != W_RETIRED then
      assert writes[w].epoch != 0 "old bank written with an old-epoch line in flight";
    end;
  end;
  shadow_written := true;
end;

-- HINTED READS

-- The gate is left out before C0, because only the epoch taken there matters here.
rule "AR enters C0"
  READS & reads_accepted < NREADS
==>
begin
  reads[reads_accepted].state := R_CLASSIFY;
  reads[reads_accepted].epoch := committed ? 1 : 0;
  reads_accepted := reads_accepted + 1;
end;

-- A decision of the old epoch after a shrinking commit gets no hint, so an old mask can
-- only come from a decision made before the commit.
ruleset r: read_index; hinted: boolean do
  rule "AR decided"
    reads[r].state = R_CLASSIFY
  ==>
  begin
    reads[r].hint := hinted & !(reads[r].epoch = 0 & committed & shrink & locked());
    reads[r].state := R_DECIDED;
    reads[r].old_mask := reads[r].hint & reads[r].epoch = 0;
    reads[r].slot := false;
    reads[r].marked := false;
    release_drains();
  end;

  rule "decision written into the gate"
    reads[r].state = R_DECIDED
  ==>
  begin
    reads[r].state := R_GATED;
  end;

  rule "AR leaves the gate"
    reads[r].state = R_GATED
  ==>
  begin
    reads[r].state := R_TABLE;
    if reads[r].hint then
      if slots_used = HINT_SLOTS then
        reads[r].hint := false;
        reads[r].old_mask := false;
        hint_dropped := true;
      else
        reads[r].slot := true;
        slots_used := slots_used + 1;
      end;
    end;
  end;

  -- The memory side may fill at any time before the last R beat, and the last moment is
  -- the one that can meet a reuse of the ways.
  rule "fill and last R beat"
    reads[r].state = R_TABLE
  ==>
  begin
    if reads[r].hint & reads[r].old_mask & shrink & ways_reused then
      error "fill with the old mask in ways given to another partition";
    end;
    if reads[r].slot then
      slots_used := slots_used - 1;
    end;
    undefine reads[r];
    reads[r].state := R_DONE;
  end;
end;

-- Software waits for COMMIT_DONE and HINT_DRAIN = 0 before it gives the taken ways away.
rule "software reuses the taken ways"
  READS & committed & shrink & !locked() & !hint_drain() & !ways_reused
==>
begin
  ways_reused := true;
end;

-- PROPERTIES

function credits_accounted(s: slice_index): boolean;
var held: 0..NWRITES * 2;
begin
  held := slices[s].credits_held;
  for w: write_index do
    if (writes[w].state = W_PARKED | writes[w].state = W_LISTED
        | writes[w].state = W_STAGED | writes[w].state = W_ISSUED)
       & writes[w].dest = s then
      held := held + 1;
    end;
  end;
  for i: write_index do
    if i < slices[s].responses.fill then
      if !slices[s].responses.slot[i].nack then
        held := held - 1;
      end;
    end;
  end;
  return held = credits_used[s];
end;

invariant "stash credits accounted"
  forall s: slice_index do credits_accounted(s) endforall;

-- Both sides of the drain rule must be reachable, or the run proves nothing about it.
cover "old-epoch stash parked behind its own slice while locked" exists w: write_index do writes[w].state = W_PARKED & is_stash(w) & old_epoch(w) & locked() & !writes[w].blocked & !drains(w) endexists;
cover "old-epoch stash parked behind another channel while locked" exists w: write_index do writes[w].state = W_PARKED & is_stash(w) & drains(w) endexists;
cover "old-epoch stash waiting for a drained port" exists w: write_index do (writes[w].state = W_PARKED | writes[w].state = W_LISTED) & is_stash(w) & nack_drained(w) endexists;
cover "old-epoch stash decided for a drained port" late_drain_seen;

invariant "lock covers every old-epoch line"
  committed -> ((in_flight[0] = 0) = forall w: write_index do
    writes[w].state = W_IDLE | writes[w].state = W_RETIRED | writes[w].epoch = 1
  endforall);

liveness "every write completes"
  accepted = NWRITES
  & forall w: write_index do writes[w].state = W_RETIRED endforall
  & forall s: slice_index do slices[s].credits_held = 0 endforall
  & (!READS | reads_accepted = NREADS & forall r: read_index do reads[r].state = R_DONE endforall);

liveness "HINT_DRAIN clears"
  !hint_drain();

-- The read run drops the drain covers above and the write run these.
cover "hint cleared in the gate by a shrink" hint_cleared;
cover "hint cleared on its way to the gate by a shrink" hint_cleared_on_way;
cover "hinted read marked by a shrink" hint_drain() & !locked();
cover "taken ways reused after the drain" ways_reused;
cover "hinted read sent without a slot" hint_dropped;
