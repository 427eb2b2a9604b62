const
  NENTRIES: 3;
  NWRITES: 3;
  NSLICES: 2;
  STASH_SLICES: 1;                      -- slices that C4 may choose
  COMPLETION_CHECK: false;              -- liveness pass, too slow but in the cut-down runs
  GROUP_SIZE: 2;                        -- entries per unpark and redirect group
  NGROUPS: (NENTRIES + GROUP_SIZE - 1) / GROUP_SIZE;
  LATE_MARKS_PIPE: true;               -- late return to parking also marks C3 to C5
  MEM: 2;                               -- memory channel index
  NO_PICK: 3;
  NCOMMITS: 1;
  PORTS: 2;                             -- upstream ports, each with a holding register
  NREADS: 1;                            -- hint-eligible ARs that enter C0
  SECOND_PORT: PORTS - 1;               -- keeps port 1's choice out of one-port runs
  HOLD_FULL: true;                      -- accept a line while the tracker is full
  ANSWER_NONE: 0;
  ANSWER_ACK: 1;
  ANSWER_NACK: 2;
  COMMIT_NONE: 0;
  COMMIT_KEEP: 1;
  COMMIT_SHRINK: 2;

type
  entry_index: 0..NENTRIES-1;
  entry_count: 0..NENTRIES;
  group_index: 0..NGROUPS-1;
  group_count: 0..NGROUPS;
  group_offset: 0..GROUP_SIZE-1;
  channel: 0..MEM;
  pick_choice: 0..NO_PICK;
  slice_index: 0..NSLICES-1;
  axi_id: 0..1;
  line_addr: 0..1;
  epoch: 0..1;
  write_count: 0..NWRITES;
  commit_count: 0..NCOMMITS;
  input_choice: 0..4;                   -- line entering C0: 0 none, else 1 + 2 * id + line
  answer_choice: ANSWER_NONE..ANSWER_NACK;
  commit_choice: COMMIT_NONE..COMMIT_SHRINK;
  flight_count: 0..NENTRIES + 2;
  port_index: 0..PORTS-1;
  port_ref: 0..PORTS;                   -- PORTS for none
  second_accept: 0..SECOND_PORT;
  read_count: 0..NREADS;
  read_stage: 1..4;

  entry_state: enum {E_FREE, E_PIPE, E_PARKED, E_LISTED, E_ISSUED};

  entry: record
    state: entry_state;
    stage: 2..5;                        -- classify stage while E_PIPE
    id: axi_id;
    line: line_addr;
    epoch: epoch;
    dest: channel;                      -- valid from C5
    id_pred: entry_index;
    line_pred: entry_index;
    id_wait: boolean;
    line_wait: boolean;
    id_tail: boolean;
    line_tail: boolean;
    held: boolean;                      -- go back to parking at the head
    blocked: boolean;                   -- shrink redirect pending
    returning: boolean;                 -- parked, but the links still see it placed
    stale_id: boolean;                  -- C4 read saw the ID predecessor returning
    stale_line: boolean;                -- C4 read saw the line predecessor returning
  end;

  c1_line: record
    valid: boolean;
    id: axi_id;
    line: line_addr;
    epoch: epoch;
    index: entry_index;
  end;

  issue_list: record
    fill: entry_count;
    slot: array [entry_index] of entry_index;
  end;

  port_slot: record
    valid: boolean;
    index: entry_index;
    restart: boolean;
  end;

  port_response: record
    valid: boolean;
    index: entry_index;
    nack: boolean;
  end;

  slice_port: record
    pick_c7: port_slot;
    request_c8: port_slot;
    need_restart: boolean;
    response: port_response;            -- registered, ACK applied next cycle
    nack_event: port_response;          -- NACK applied a cycle after the ACK would be
  end;

  slice_request: record
    index: entry_index;
    restart: boolean;
  end;

  slice_model: record
    fill: entry_count;
    slot: array [entry_index] of slice_request;
    window: boolean;                    -- go-back-N window open
  end;

  memory_port: record
    pick_c7: port_slot;
    request_c8: port_slot;
    pending: issue_list;                -- sent, waiting for B
    response: port_response;
  end;

  entry_flags: array [entry_index] of boolean;

  downstream_choice: record
    answer0: answer_choice;
    answer1: answer_choice;
    ready0: boolean;
    ready1: boolean;
    memory_b: boolean;
    eligible: array [channel] of boolean;  -- follows from the rest, kept to speed up the guards
  end;
  entry_table: array [entry_index] of entry;

  held_line: record
    valid: boolean;
    epoch: epoch;                       -- of the acceptance cycle
    order: 0..NWRITES-1;                -- checker only: place in acceptance order
  end;

  read_slot: record
    valid: boolean;
    epoch: epoch;
  end;

var
  entries: entry_table;
  c1: c1_line;
  lists: array [channel] of issue_list;
  ports: array [slice_index] of slice_port;
  slices: array [slice_index] of slice_model;
  memory: memory_port;
  written: write_count;
  active: epoch;
  commits: commit_count;
  shrink_old: boolean;
  shadow_locked: boolean;
  holds: array [port_index] of held_line;
  hold_older: port_index;               -- valid while both holding registers are full
  write_pointer: port_index;
  read_pointer: port_index;
  read_last: boolean;                   -- an AR entered C0 most recently
  offers: array [port_index] of boolean;  -- gate offers an AR to C0
  reads_taken: read_count;
  reads: array [read_stage] of read_slot;  -- ARs in C1 to C4
  decided_epoch: epoch;                 -- checker only: epoch of the last decision
  commit_pending: commit_choice;        -- COMMIT access phase in the coming cycle
  arriving: port_ref;                   -- AR handshake in the coming cycle, PORTS for none
  in_flight: array [epoch] of flight_count;
  unpark_group: group_count;            -- chosen a cycle before the search
  unpark_copy: entry_flags;             -- registered candidates of that group, less the last choice
  unpark_next: entry_count;             -- found by the search, applied next cycle or kept
  unpark_group_last: group_index;
  unpark_entry_last: array [group_index] of group_offset;
  redirect_group: group_count;
  redirect_next: entry_count;
  chosen: boolean;                      -- downstream behaviour of this cycle is fixed
  downstream: downstream_choice;
  landed: entry_flags;                  -- checker only
  before: array [entry_index] of entry_flags;   -- checker only: row must land after column

-- STATE QUERIES

function live(e: entry_index): boolean;
begin
  return entries[e].state != E_FREE;
end;

function locked(): boolean;
begin
  return shadow_locked;
end;

function held_count(): 0..PORTS;
var n: 0..PORTS;
begin
  n := 0;
  for p: port_index do
    if holds[p].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function oldest_hold(): port_index;
begin
  if held_count() = 2 then
    return hold_older;
  end;
  for p: port_index do
    if holds[p].valid then
      return p;
    end;
  end;
  error "no held line";
  return 0;
end;

function other_port(p: port_index): port_index;
begin
  return (PORTS = 1) ? p : 1 - p;
end;

function inputs(accept0: 0..1; accept1: second_accept; p: port_index): 0..1;
begin
  return (p = 0) ? accept0 : accept1;
end;

function old_line(e: entry_index): boolean;
begin
  return entries[e].epoch != active;
end;

-- The links see a head that went back to parking as placed for one more cycle.
function placed(now: entry_table; p: entry_index; c: channel): boolean;
begin
  return (now[p].state = E_LISTED | now[p].state = E_ISSUED | now[p].state = E_PARKED & now[p].returning)
       & now[p].dest = c;
end;

function on_channel(p: entry_index; c: channel): boolean;
begin
  return placed(entries, p, c);
end;

function stopped(c: channel): boolean;
begin
  return exists e: entry_index do
    entries[e].state = E_PARKED & entries[e].returning & entries[e].dest = c
  endexists;
end;

function waits_allow(e: entry_index; c: channel): boolean;
begin
  return (!entries[e].id_wait | on_channel(entries[e].id_pred, c))
       & (!entries[e].line_wait | on_channel(entries[e].line_pred, c));
end;

function bound_elsewhere(e: entry_index): boolean;
begin
  return entries[e].id_wait & entries[entries[e].id_pred].dest != entries[e].dest
       | entries[e].line_wait & entries[entries[e].line_pred].dest != entries[e].dest;
end;

function waits_allowed(now: entry_table; e: entry_index; c: channel): boolean;
begin
  return (!now[e].id_wait | placed(now, now[e].id_pred, c))
       & (!now[e].line_wait | placed(now, now[e].line_pred, c));
end;

-- The C5 line uses its C4 read. A predecessor seen returning there still counts as placed,
-- because nothing can move it in the two cycles after it parks.
function join_allowed(now: entry_table; e: entry_index; c: channel): boolean;
begin
  return (!now[e].id_wait | placed(now, now[e].id_pred, c)
          | now[e].stale_id & now[now[e].id_pred].dest = c)
       & (!now[e].line_wait | placed(now, now[e].line_pred, c)
          | now[e].stale_line & now[now[e].line_pred].dest = c);
end;

-- UNPARK AND REDIRECT ENGINES

function unpark_ok(e: entry_index): boolean;
begin
  return entries[e].state = E_PARKED & !entries[e].blocked & waits_allow(e, entries[e].dest);
end;

-- The drain takes only stashes that wait on another channel. One whose predecessors are
-- all bound for its own slice stays parked, even behind a parked predecessor.
function drains(e: entry_index): boolean;
begin
  return entries[e].state = E_PARKED & entries[e].dest != MEM & old_line(e) & locked()
       & bound_elsewhere(e);
end;

function redirect_ok(e: entry_index): boolean;
begin
  if entries[e].state = E_PARKED then
    return entries[e].blocked | drains(e);
  end;
  if entries[e].state = E_LISTED & entries[e].blocked & !entries[e].held then
    return lists[entries[e].dest].slot[0] = e;
  end;
  return false;
end;

function group_entry(g: group_index; o: group_offset): entry_count;
begin
  if g * GROUP_SIZE + o < NENTRIES then
    return g * GROUP_SIZE + o;
  end;
  return NENTRIES;
end;

function group_has(candidates: entry_flags; g: group_index): boolean;
begin
  return exists o: group_offset do
    group_entry(g, o) != NENTRIES & candidates[group_entry(g, o)]
  endexists;
end;

-- Round robin over the groups, starting after the last one chosen
function unpark_group_choice(candidates: entry_flags): group_count;
var g: group_index;
begin
  for i := 1 to NGROUPS do
    g := (unpark_group_last + i) % NGROUPS;
    if group_has(candidates, g) then
      return g;
    end;
  end;
  return NGROUPS;
end;

-- Round robin inside the group, over the registered copy. The copy leaves out the entry
-- chosen in the cycle before, so a group whose last candidate that was can come up empty.
function unpark_search(): entry_count;
var e: entry_count;
begin
  if unpark_group = NGROUPS then
    return NENTRIES;
  end;
  for i := 1 to GROUP_SIZE do
    e := group_entry(unpark_group, (unpark_entry_last[unpark_group] + i) % GROUP_SIZE);
    if e != NENTRIES then
      if unpark_copy[e] then
        return e;
      end;
    end;
  end;
  return NENTRIES;
end;

function group_count_of(candidates: entry_flags; g: group_index): 0..GROUP_SIZE;
var n: 0..GROUP_SIZE;
begin
  n := 0;
  for o: group_offset do
    if group_entry(g, o) != NENTRIES then
      if candidates[group_entry(g, o)] then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Lowest open group. The group searched now stays open only with a second candidate.
function redirect_group_choice(candidates: entry_flags): group_count;
begin
  for g: group_index do
    if g = redirect_group then
      if group_count_of(candidates, g) >= 2 then
        return g;
      end;
    elsif group_has(candidates, g) then
      return g;
    end;
  end;
  return NGROUPS;
end;

-- Lowest candidate of the chosen group, on the live state less the last choice
function redirect_search(candidates: entry_flags): entry_count;
var e: entry_count;
begin
  if redirect_group = NGROUPS then
    return NENTRIES;
  end;
  for o: group_offset do
    e := group_entry(redirect_group, o);
    if e != NENTRIES then
      if candidates[e] then
        return e;
      end;
    end;
  end;
  return NENTRIES;
end;

function c5_entry(): entry_count;
begin
  for e: entry_index do
    if entries[e].state = E_PIPE then
      if entries[e].stage = 5 then
        return e;
      end;
    end;
  end;
  return NENTRIES;
end;

function c4_present(): boolean;
begin
  return exists e: entry_index do entries[e].state = E_PIPE & entries[e].stage = 4 endexists;
end;

function free_index(): entry_count;
begin
  for e: entry_index do
    if entries[e].state = E_FREE & !(c1.valid & c1.index = e) then
      return e;
    end;
  end;
  return NENTRIES;
end;

-- EGRESS ELIGIBILITY

function port_room(c: channel; ready0: boolean; ready1: boolean): boolean;
var ready: boolean;
begin
  if c = MEM then
    return true;
  end;
  ready := (c = 0) ? ready0 : ready1;
  if ports[c].need_restart then
    return !ports[c].pick_c7.valid & !ports[c].request_c8.valid
         & slices[c].fill = 0 & !ports[c].response.valid & !ports[c].nack_event.valid;
  end;
  return !ports[c].pick_c7.valid | !ports[c].request_c8.valid | ready;
end;

-- Head the scheduler would take from channel c, or NENTRIES.
function pick_candidate(c: channel): entry_count;
var h: entry_index;
begin
  if lists[c].fill > 0 then
    h := lists[c].slot[0];
    if !entries[h].held & !entries[h].blocked then
      return h;
    end;
  end;
  return NENTRIES;
end;

function eligible(c: channel; ready0: boolean; ready1: boolean): boolean;
begin
  return pick_candidate(c) != NENTRIES & !stopped(c) & port_room(c, ready0, ready1);
end;

function downstream_legal(answer0: answer_choice; answer1: answer_choice;
                          ready0: boolean; ready1: boolean; memory_b: boolean): boolean;
begin
  if answer0 != ANSWER_NONE then
    if slices[0].fill = 0 then
      return false;
    end;
    if answer0 = ANSWER_ACK & slices[0].window & !slices[0].slot[0].restart then
      return false;
    end;
  end;
  if answer1 != ANSWER_NONE then
    if slices[1].fill = 0 then
      return false;
    end;
    if answer1 = ANSWER_ACK & slices[1].window & !slices[1].slot[0].restart then
      return false;
    end;
  end;
  if memory_b & memory.pending.fill = 0 then
    return false;
  end;
  if !ready0 & !ports[0].request_c8.valid then
    return false;
  end;
  if !ready1 & !ports[1].request_c8.valid then
    return false;
  end;
  return true;
end;

-- A held line's ID and line are first read at C1, so they are chosen when it enters C0.
-- IDs and lines are only compared, so the first line to enter is taken as ID 0, line 0.
function write_enters(accept0: 0..1; accept1: second_accept): boolean;
var wants: boolean;
begin
  wants := (held_count() > 0 | accept0 = 1 | accept1 = 1) & free_index() != NENTRIES;
  return wants & !((exists p: port_index do offers[p] endexists) & !read_last);
end;

function ingress_legal(accept0: 0..1; accept1: second_accept; content: input_choice): boolean;
var accepts: 0..2;
begin
  accepts := 0;
  for p: port_index do
    if inputs(accept0, accept1, p) != 0 then
      if holds[p].valid then
        return false;
      end;
      accepts := accepts + 1;
    end;
  end;
  if written + accepts > NWRITES then
    return false;
  end;
  if !HOLD_FULL & accepts > 0 & free_index() = NENTRIES then
    return false;
  end;
  if write_enters(accept0, accept1) then
    return content != 0 & (written - held_count() > 0 | content = 1);
  end;
  return content = 0;
end;

function cycle_legal(target: channel; pick: pick_choice): boolean;
begin
  if target != 0 then
    if !c4_present() | target != MEM & target >= STASH_SLICES then
      return false;
    end;
  end;
  -- A slice grant in the commit cycle is dropped after the arbiter.
  if commit_pending != COMMIT_NONE then
    return pick = NO_PICK | pick = MEM & downstream.eligible[MEM];
  end;
  if pick = NO_PICK then
    return forall c: channel do !downstream.eligible[c] endforall;
  end;
  return downstream.eligible[pick];
end;

-- CHECKER

procedure land(e: entry_index; var landing: entry_flags);
begin
  assert live(e) "landing of a free entry";
  assert !landed[e] "write landed twice";
  for v: entry_index do
    assert !before[e][v] "write landed ahead of an older write of its ID or line";
  end;
  assert !landing[e] "write landed twice in a cycle";
  landing[e] := true;
end;

-- A decision reads the bank of its epoch, which must be active or locked, and decisions
-- reach C4 in epoch order.
procedure decide(e: epoch);
begin
  assert e = active | locked() "decision read a bank open to software";
  assert e >= decided_epoch "decision out of epoch order";
  decided_epoch := e;
end;

-- LIST HELPERS

procedure list_pop(var list: issue_list);
begin
  for i: entry_index do
    if i + 1 < list.fill then
      list.slot[i] := list.slot[i + 1];
    end;
  end;
  list.fill := list.fill - 1;
  undefine list.slot[list.fill];
end;

procedure list_push(var list: issue_list; e: entry_index);
begin
  assert list.fill < NENTRIES "issue list overflow";
  list.slot[list.fill] := e;
  list.fill := list.fill + 1;
end;

-- CLOCK

procedure clock(accept0: 0..1; accept1: second_accept; content: input_choice; target: channel;
                pick: pick_choice);
var now: entry_table;                  -- state at the start of the cycle
var retire_event: entry_flags;
var leave_event: entry_flags;
var settle: entry_flags;               -- entry moves to a list or parks this cycle
var settle_to: array [entry_index] of channel;
var landing: entry_flags;
var unpark: entry_count;
var redirect: entry_count;
var unpark_candidates: entry_flags;
var redirect_candidates: entry_flags;
var unpark_found: entry_count;
var redirect_found: entry_count;
var unpark_chosen: group_count;
var unpark_hold: boolean;
var redirect_chosen: group_count;
var late_event: entry_flags;
var picked: entry_count;
var c5: entry_count;
var alloc: entry_count;
var answer: answer_choice;
var ready: boolean;
var r: entry_index;
var h: entry_index;
var sent: boolean;
var matches: 0..NENTRIES;
var c0_index: entry_count;
var restart: array [slice_index] of boolean;
var now_reads: array [read_stage] of read_slot;
var first: port_ref;
var second: port_ref;
var first_held: boolean;
var write_wants: boolean;
var read_port: port_ref;
var take_read: boolean;
var take_write: boolean;
var read_epoch: epoch;
var entered: 0..NWRITES;
var order: 0..NWRITES;
var commit: commit_choice;
var accepted: 0..2;
var held_before: 0..PORTS;
var p: port_ref;
var c4_line: boolean;
begin
  commit := commit_pending;
  now := entries;
  now_reads := reads;
  c4_line := c4_present();
  c0_index := free_index();
  picked := NENTRIES;
  if pick != NO_PICK then
    picked := pick_candidate(pick);
    assert picked != NENTRIES "pick without a candidate";
  end;
  for s: slice_index do
    restart[s] := ports[s].need_restart;
  end;
  for e: entry_index do
    retire_event[e] := false;
    late_event[e] := false;
    leave_event[e] := false;
    settle[e] := false;
    undefine settle_to[e];
    landing[e] := false;
  end;

  -- Engines, all on the state at the start of the cycle
  unpark := NENTRIES;
  unpark_hold := false;
  if unpark_next != NENTRIES then
    assert entries[unpark_next].state != E_FREE & entries[unpark_next].state != E_PIPE
      "kept unpark choice no longer parked or placed";
    if stopped(entries[unpark_next].dest) then
      unpark_hold := true;
    elsif unpark_ok(unpark_next) then
      unpark := unpark_next;
    end;
  end;
  redirect := NENTRIES;
  if redirect_next != NENTRIES then
    if redirect_ok(redirect_next) then
      redirect := redirect_next;
    end;
  end;
  for e: entry_index do
    unpark_candidates[e] := unpark_ok(e) & e != unpark;
    redirect_candidates[e] := redirect_ok(e) & e != redirect_next;
  end;
  unpark_found := unpark_search();
  redirect_found := redirect_search(redirect_candidates);
  unpark_chosen := unpark_group_choice(unpark_candidates);
  redirect_chosen := redirect_group_choice(redirect_candidates);

  -- Links see last cycle's returns to parking
  for e: entry_index do
    if now[e].state = E_PARKED then
      if now[e].returning then
        late_event[e] := true;
        leave_event[e] := true;
        entries[e].returning := false;
      end;
    end;
  end;

  -- Registered responses
  for s: slice_index do
    if ports[s].nack_event.valid then
      r := ports[s].nack_event.index;
      if now[r].state != E_ISSUED | now[r].dest != s then
        error "NACK for an entry not issued on that port";
      end;
      leave_event[r] := true;
      settle[r] := true;
      settle_to[r] := MEM;
    end;
    undefine ports[s].nack_event;
    ports[s].nack_event.valid := false;
    if ports[s].response.valid then
      r := ports[s].response.index;
      if now[r].state != E_ISSUED | now[r].dest != s then
        error "slice response for an entry not issued on that port";
      end;
      if ports[s].response.nack then
        ports[s].nack_event := ports[s].response;
      else
        retire_event[r] := true;
      end;
    end;
  end;
  if memory.response.valid then
    r := memory.response.index;
    if now[r].state != E_ISSUED | now[r].dest != MEM then
      error "B for an entry not issued to memory";
    end;
    retire_event[r] := true;
  end;

  -- Held heads go back to parking
  for c: channel do
    if lists[c].fill > 0 then
      h := lists[c].slot[0];
      if now[h].held then
        list_pop(lists[c]);
        entries[h].state := E_PARKED;
        entries[h].held := false;
        entries[h].returning := true;
      end;
    end;
  end;

  -- One redirect a cycle
  if redirect != NENTRIES then
    if now[redirect].state = E_LISTED then
      list_pop(lists[now[redirect].dest]);
    end;
    leave_event[redirect] := true;
    settle[redirect] := true;
    settle_to[redirect] := MEM;
  end;

  -- One unpark a cycle
  if unpark != NENTRIES then
    settle[unpark] := true;
    settle_to[unpark] := now[unpark].dest;
  end;

  -- C5 decision written, list join without the predecessor check
  c5 := c5_entry();
  if c5 != NENTRIES then
    settle[c5] := true;
    settle_to[c5] := now[c5].dest;
  end;

  -- Egress pick from the registered list heads
  if pick != NO_PICK then
    if pick != MEM then
      assert !(old_line(picked) & shrink_old) "old-epoch stash issued after a shrinking commit";
    end;
    list_pop(lists[pick]);
  end;

  -- Slices answer the oldest request
  for s: slice_index do
    answer := (s = 0) ? downstream.answer0 : downstream.answer1;
    undefine ports[s].response;
    ports[s].response.valid := false;
    if answer != ANSWER_NONE then
      r := slices[s].slot[0].index;
      if slices[s].slot[0].restart then
        slices[s].window := false;
      end;
      if answer = ANSWER_NACK then
        slices[s].window := true;
        ports[s].need_restart := true;
      else
        land(r, landing);
      end;
      ports[s].response.valid := true;
      ports[s].response.index := r;
      ports[s].response.nack := answer = ANSWER_NACK;
      for i: entry_index do
        if i + 1 < slices[s].fill then
          slices[s].slot[i] := slices[s].slot[i + 1];
        end;
      end;
      slices[s].fill := slices[s].fill - 1;
      undefine slices[s].slot[slices[s].fill];
    end;
  end;

  -- Slice port stages C7 and C8
  for s: slice_index do
    ready := (s = 0) ? downstream.ready0 : downstream.ready1;
    sent := ports[s].request_c8.valid & ready;
    if sent then
      slices[s].slot[slices[s].fill].index := ports[s].request_c8.index;
      slices[s].slot[slices[s].fill].restart := ports[s].request_c8.restart;
      slices[s].fill := slices[s].fill + 1;
    end;
    if !ports[s].request_c8.valid | sent then
      ports[s].request_c8 := ports[s].pick_c7;
      undefine ports[s].pick_c7;
      ports[s].pick_c7.valid := false;
    end;
    if pick = s then
      assert !ports[s].pick_c7.valid "pick into a full port stage";
      ports[s].pick_c7.valid := true;
      ports[s].pick_c7.index := picked;
      ports[s].pick_c7.restart := restart[s];
      if restart[s] then
        ports[s].need_restart := false;
      end;
    end;
    if !ports[s].request_c8.valid then
      undefine ports[s].request_c8;
      ports[s].request_c8.valid := false;
    end;
  end;

  -- Memory port, always ready
  if memory.request_c8.valid then
    land(memory.request_c8.index, landing);
    list_push(memory.pending, memory.request_c8.index);
  end;
  memory.request_c8 := memory.pick_c7;
  undefine memory.pick_c7;
  memory.pick_c7.valid := false;
  if pick = MEM then
    memory.pick_c7.valid := true;
    memory.pick_c7.index := picked;
    memory.pick_c7.restart := false;
  end;
  undefine memory.response;
  memory.response.valid := false;
  if downstream.memory_b then
    memory.response.valid := true;
    memory.response.index := memory.pending.slot[0];
    list_pop(memory.pending);
  end;

  -- Entries
  for e: entry_index do
    if retire_event[e] then
      assert landed[e] "retired before landing";
      in_flight[now[e].epoch] := in_flight[now[e].epoch] - 1;
      undefine entries[e];
      entries[e].state := E_FREE;
    elsif e = picked then
      entries[e].state := E_ISSUED;
    elsif settle[e] then
      assert !(now[e].state = E_PARKED & now[e].returning) "entry moved while the links see it placed";
      if settle_to[e] = MEM & now[e].dest != MEM then
        entries[e].blocked := false;
      end;
      entries[e].dest := settle_to[e];
      entries[e].held := false;
      if e = c5 then
        entries[e].state := E_LISTED;
        entries[e].held := now[e].held | !join_allowed(now, e, settle_to[e]);
        undefine entries[e].stale_id;
        undefine entries[e].stale_line;
      elsif waits_allowed(now, e, settle_to[e]) then
        entries[e].state := E_LISTED;
      else
        entries[e].state := E_PARKED;
      end;
    elsif now[e].state = E_PIPE & now[e].stage < 5 then
      entries[e].stage := now[e].stage + 1;
      if now[e].stage = 4 then
        decide(now[e].epoch);
        entries[e].dest := (target != MEM & old_line(e) & shrink_old) ? MEM : target;
        entries[e].stale_id := now[e].id_wait & late_event[now[e].id_pred];
        entries[e].stale_line := now[e].line_wait & late_event[now[e].line_pred];
      end;
    end;
  end;

  -- Appends in index order; the entries are never ordered among themselves
  for e: entry_index do
    if settle[e] & entries[e].state = E_LISTED then
      list_push(lists[entries[e].dest], e);
    end;
  end;

  -- Events clear waits and mark left predecessors
  for e: entry_index do
    if entries[e].state != E_FREE then
      if entries[e].id_wait then
        if entries[e].state = E_LISTED & leave_event[entries[e].id_pred] then
          entries[e].held := true;
        end;
        if LATE_MARKS_PIPE & entries[e].state = E_PIPE & entries[e].stage >= 4
           & late_event[entries[e].id_pred] then
          entries[e].held := true;
        end;
        if retire_event[entries[e].id_pred] then
          entries[e].id_wait := false;
          undefine entries[e].id_pred;
        end;
      end;
      if entries[e].line_wait then
        if entries[e].state = E_LISTED & leave_event[entries[e].line_pred] then
          entries[e].held := true;
        end;
        if LATE_MARKS_PIPE & entries[e].state = E_PIPE & entries[e].stage >= 4
           & late_event[entries[e].line_pred] then
          entries[e].held := true;
        end;
        if retire_event[entries[e].line_pred] then
          entries[e].line_wait := false;
          undefine entries[e].line_pred;
        end;
      end;
    end;
  end;

  -- Landing
  for e: entry_index do
    if landing[e] then
      landed[e] := true;
      for v: entry_index do
        before[v][e] := false;
      end;
    end;
  end;
  for e: entry_index do
    if retire_event[e] then
      landed[e] := false;
    end;
  end;

  -- C1 compare and allocate, forwarding this cycle's retirements
  alloc := NENTRIES;
  if c1.valid then
    alloc := c1.index;
    assert entries[alloc].state = E_FREE "allocation of a live entry";
    entries[alloc].state := E_PIPE;
    entries[alloc].stage := 2;
    entries[alloc].id := c1.id;
    entries[alloc].line := c1.line;
    entries[alloc].epoch := c1.epoch;
    entries[alloc].id_wait := false;
    entries[alloc].line_wait := false;
    entries[alloc].id_tail := true;
    entries[alloc].line_tail := true;
    entries[alloc].held := false;
    entries[alloc].blocked := false;
    entries[alloc].returning := false;
    matches := 0;
    for v: entry_index do
      if now[v].state != E_FREE then
        if now[v].id = c1.id & now[v].id_tail then
          matches := matches + 1;
          if !retire_event[v] then
            entries[alloc].id_wait := true;
            entries[alloc].id_pred := v;
            entries[v].id_tail := false;
          end;
        end;
      end;
    end;
    assert matches <= 1 "two ID chain tails";
    matches := 0;
    for v: entry_index do
      if now[v].state != E_FREE then
        if now[v].line = c1.line & now[v].line_tail then
          matches := matches + 1;
          if !retire_event[v] then
            entries[alloc].line_wait := true;
            entries[alloc].line_pred := v;
            entries[v].line_tail := false;
          end;
        end;
      end;
    end;
    assert matches <= 1 "two line chain tails";
    for v: entry_index do
      before[alloc][v] := false;
      if entries[v].state != E_FREE & v != alloc & !landed[v] then
        if entries[v].id = c1.id | entries[v].line = c1.line then
          before[alloc][v] := true;
        end;
      end;
    end;
  end;

  -- AR decision in C4 and the AR stages
  if now_reads[4].valid then
    assert !c4_line "two decisions in one cycle";
    decide(now_reads[4].epoch);
  end;
  for i := 4 to 2 by -1 do
    reads[i] := now_reads[i - 1];
  end;
  undefine reads[1];
  reads[1].valid := false;

  -- Write candidates, held lines first and the older of two first
  first := PORTS;
  second := PORTS;
  first_held := false;
  if held_count() = 2 then
    first := hold_older;
    second := other_port(hold_older);
    first_held := true;
  elsif held_count() = 1 then
    first := oldest_hold();
    first_held := true;
    if inputs(accept0, accept1, other_port(first)) != 0 then
      second := other_port(first);
    end;
  elsif inputs(accept0, accept1, write_pointer) != 0 then
    first := write_pointer;
    if PORTS = 2 & inputs(accept0, accept1, other_port(write_pointer)) != 0 then
      second := other_port(write_pointer);
    end;
  elsif PORTS = 2 & inputs(accept0, accept1, other_port(write_pointer)) != 0 then
    first := other_port(write_pointer);
  end;
  write_wants := first != PORTS & c0_index != NENTRIES;

  -- C0 select between an AR and a write, alternating when both want it
  read_port := PORTS;
  if offers[read_pointer] then
    read_port := read_pointer;
  elsif offers[other_port(read_pointer)] then
    read_port := other_port(read_pointer);
  end;
  take_read := read_port != PORTS & (!write_wants | !read_last);
  take_write := write_wants & !take_read;

  -- An AR takes the epoch a write line would take in C0
  if take_read then
    if held_count() > 0 then
      read_epoch := holds[oldest_hold()].epoch;
    else
      read_epoch := active;
    end;
    reads[1].valid := true;
    reads[1].epoch := read_epoch;
    offers[read_port] := false;
    read_pointer := other_port(read_port);
    read_last := true;
  end;

  -- The first write candidate enters C0, the others wait in their holding registers
  held_before := held_count();
  entered := written - held_before;
  order := written;
  accepted := 0;
  undefine c1;
  c1.valid := false;
  for rank := 0 to 1 do
    p := (rank = 0) ? first : second;
    if p != PORTS then
      if rank = 0 & first_held | rank = 1 & held_before = 2 then
        if rank = 0 & take_write then
          assert holds[p].order = entered "line entered C0 out of acceptance order";
          c1.valid := true;
          c1.id := (content - 1) / 2;
          c1.line := (content - 1) % 2;
          c1.epoch := holds[p].epoch;
          c1.index := c0_index;
          undefine holds[p];
          holds[p].valid := false;
        end;
      else
        in_flight[active] := in_flight[active] + 1;
        accepted := accepted + 1;
        if rank = 0 & take_write then
          assert order = entered "line entered C0 out of acceptance order";
          c1.valid := true;
          c1.id := (content - 1) / 2;
          c1.line := (content - 1) % 2;
          c1.epoch := active;
          c1.index := c0_index;
        else
          holds[p].valid := true;
          holds[p].epoch := active;
          holds[p].order := order;
        end;
        order := order + 1;
      end;
    end;
  end;
  if take_write then
    read_last := false;
  end;
  written := written + accepted;
  if accepted = 2 then
    write_pointer := other_port(write_pointer);
  end;

  -- The older of two held lines is the first candidate that did not enter
  undefine hold_older;
  if held_count() = 2 then
    hold_older := first;
  end;

  -- An AR handshake is offered to C0 from the next cycle
  if arriving != PORTS then
    offers[arriving] := true;
    arriving := PORTS;
  end;

  -- The lock holds while an old-epoch line is in flight or an old-epoch AR is in C1 to C4
  if shadow_locked & in_flight[1 - active] = 0
     & forall i: read_stage do !now_reads[i].valid | now_reads[i].epoch = active endforall then
    shadow_locked := false;
  end;

  -- Commit at the cycle boundary
  commit_pending := COMMIT_NONE;
  if commit != COMMIT_NONE then
    commits := commits + 1;
    active := 1 - active;
    shadow_locked := true;
    shrink_old := commit = COMMIT_SHRINK;
    for e: entry_index do
      if entries[e].state != E_FREE & commit = COMMIT_SHRINK then
        if entries[e].state = E_PARKED | entries[e].state = E_LISTED
           | (entries[e].state = E_PIPE & entries[e].stage = 5) then
          if entries[e].dest != MEM then
            entries[e].blocked := true;
          end;
        end;
      end;
    end;
  end;

  -- Engine registers
  -- A stopped choice is kept with both pointers and the group, and the search of this cycle
  -- is dropped, so the stop does not cost the entry its turn. The copy is taken again.
  undefine unpark_copy;
  if unpark_hold then
    unpark_chosen := unpark_group;
  else
    if unpark_found != NENTRIES then
      unpark_entry_last[unpark_group] := unpark_found % GROUP_SIZE;
    end;
    unpark_next := unpark_found;
    unpark_group := unpark_chosen;
    if unpark_chosen != NGROUPS then
      unpark_group_last := unpark_chosen;
    end;
  end;
  if unpark_chosen != NGROUPS then
    for o: group_offset do
      if group_entry(unpark_chosen, o) != NENTRIES then
        unpark_copy[group_entry(unpark_chosen, o)] := unpark_candidates[group_entry(unpark_chosen, o)]
                                                      & group_entry(unpark_chosen, o) != unpark_next;
      end;
    end;
  end;
  redirect_next := redirect_found;
  redirect_group := redirect_chosen;
end;

-- INITIAL STATE

startstate
begin
  for e: entry_index do
    undefine entries[e];
    entries[e].state := E_FREE;
    landed[e] := false;
    for v: entry_index do
      before[e][v] := false;
    end;
  end;
  undefine c1;
  c1.valid := false;
  for c: channel do
    undefine lists[c];
    lists[c].fill := 0;
  end;
  for s: slice_index do
    undefine ports[s];
    ports[s].pick_c7.valid := false;
    ports[s].request_c8.valid := false;
    ports[s].need_restart := false;
    ports[s].response.valid := false;
    ports[s].nack_event.valid := false;
    undefine slices[s];
    slices[s].fill := 0;
    slices[s].window := false;
  end;
  undefine memory;
  memory.pick_c7.valid := false;
  memory.request_c8.valid := false;
  memory.pending.fill := 0;
  memory.response.valid := false;
  written := 0;
  active := 0;
  commits := 0;
  shrink_old := false;
  in_flight[0] := 0;
  in_flight[1] := 0;
  unpark_group := NGROUPS;
  undefine unpark_copy;
  unpark_next := NENTRIES;
  unpark_group_last := NGROUPS - 1;
  for g: group_index do
    unpark_entry_last[g] := (g = NGROUPS - 1) ? NENTRIES - 1 - g * GROUP_SIZE : GROUP_SIZE - 1;
  end;
  redirect_group := NGROUPS;
  redirect_next := NENTRIES;
  chosen := false;
  undefine downstream;
  shadow_locked := false;
  for p: port_index do
    undefine holds[p];
    holds[p].valid := false;
    offers[p] := false;
  end;
  undefine hold_older;
  write_pointer := 0;
  read_pointer := 0;
  read_last := true;
  reads_taken := 0;
  for i: read_stage do
    undefine reads[i];
    reads[i].valid := false;
  end;
  decided_epoch := 0;
  commit_pending := COMMIT_NONE;
  arriving := PORTS;
end;

-- The downstream side is chosen first to keep the rule count small.
ruleset answer0: answer_choice; answer1: answer_choice;
        ready0: boolean; ready1: boolean; memory_b: boolean do
  rule "slices and memory"
    !chosen & downstream_legal(answer0, answer1, ready0, ready1, memory_b)
  ==>
  begin
    chosen := true;
    downstream.answer0 := answer0;
    downstream.answer1 := answer1;
    downstream.ready0 := ready0;
    downstream.ready1 := ready1;
    downstream.memory_b := memory_b;
    for c: channel do
      downstream.eligible[c] := eligible(c, ready0, ready1);
    end;
  end;
end;

-- Software and the read gates act at the start of a cycle, before the downstream side.
ruleset commit: COMMIT_KEEP..COMMIT_SHRINK do
  rule "COMMIT access phase"
    !chosen & commit_pending = COMMIT_NONE & commits < NCOMMITS & !locked()
  ==>
  begin
    commit_pending := commit;
  end;
end;

ruleset p: port_index do
  rule "AR handshake"
    !chosen & arriving = PORTS & reads_taken < NREADS & !offers[p]
  ==>
  begin
    arriving := p;
    reads_taken := reads_taken + 1;
  end;
end;

ruleset accept0: 0..1; accept1: second_accept; content: input_choice;
        target: channel; pick: pick_choice do
  rule "clock"
    chosen & ingress_legal(accept0, accept1, content) & cycle_legal(target, pick)
  ==>
  begin
    clock(accept0, accept1, content, target, pick);
    chosen := false;
    undefine downstream;
  end;
end;

-- PROPERTIES

invariant "old bank unlocked only with no old-epoch line or AR in flight"
  !locked() ->
    !(c1.valid & c1.epoch != active)
    & forall e: entry_index do entries[e].state = E_FREE | entries[e].epoch = active endforall
    & forall p: port_index do !holds[p].valid | holds[p].epoch = active endforall
    & forall i: read_stage do !reads[i].valid | reads[i].epoch = active endforall;

-- Both sides of the drain rule must be reachable, or the run proves nothing about it.
cover "old-epoch stash parked behind its own slice while locked" exists e: entry_index do entries[e].state = E_PARKED & entries[e].dest != MEM & old_line(e) & locked() & !entries[e].blocked & !bound_elsewhere(e) endexists;
cover "old-epoch stash parked behind another channel while locked" exists e: entry_index do drains(e) endexists;

-- The C0 select must be seen to hold lines and hand an AR the held line's old epoch.
cover "line held for a full tracker" held_count() > 0 & free_index() = NENTRIES;
cover "both holding registers full" held_count() = 2;
cover "AR took the old epoch of a held line" reads[1].valid & reads[1].epoch != active & exists p: port_index do holds[p].valid & holds[p].epoch != active endexists;

-- These two need three live entries, so the two-entry run drops them.
cover "list stopped with a successor of the returning head listed" exists h: entry_index do exists e: entry_index do entries[h].state = E_PARKED & entries[h].returning & entries[e].state = E_LISTED & (entries[e].id_wait & entries[e].id_pred = h | entries[e].line_wait & entries[e].line_pred = h) endexists endexists;
cover "C4 read saw a predecessor returning to parking" exists e: entry_index do entries[e].state = E_PIPE & entries[e].stage = 5 & (entries[e].stale_id | entries[e].stale_line) endexists;

-- Deadlock: work remains, yet no stage, port, queue or list can move even with every
-- downstream agent ready and answering.
function can_move(): boolean;
begin
  if c1.valid | written < NWRITES & held_count() < PORTS | reads_taken < NREADS
     | arriving != PORTS then
    return true;
  end;
  if held_count() > 0 & free_index() != NENTRIES then
    return true;
  end;
  for p: port_index do
    if offers[p] then
      return true;
    end;
  end;
  for i: read_stage do
    if reads[i].valid then
      return true;
    end;
  end;
  if memory.pick_c7.valid | memory.request_c8.valid | memory.pending.fill > 0 | memory.response.valid then
    return true;
  end;
  for s: slice_index do
    if ports[s].pick_c7.valid | ports[s].request_c8.valid | ports[s].response.valid
       | ports[s].nack_event.valid | slices[s].fill > 0 then
      return true;
    end;
  end;
  for e: entry_index do
    if entries[e].state = E_PIPE | unpark_ok(e) | redirect_ok(e) then
      return true;
    end;
    if entries[e].state = E_PARKED then
      if entries[e].returning then
        return true;
      end;
    end;
  end;
  if unpark_group != NGROUPS | unpark_next != NENTRIES
     | redirect_group != NGROUPS | redirect_next != NENTRIES then
    return true;
  end;
  for c: channel do
    if lists[c].fill > 0 then
      if entries[lists[c].slot[0]].held then
        return true;
      end;
    end;
    if eligible(c, true, true) then
      return true;
    end;
  end;
  return false;
end;

invariant "no deadlock"
  !chosen & (written < NWRITES | held_count() > 0 | reads_taken < NREADS
             | exists e: entry_index do entries[e].state != E_FREE endexists)
  -> can_move();

-- The deadlock check misses a loop that keeps moving, so completion is checked where it fits.
liveness "every write completes"
  !COMPLETION_CHECK
  | written = NWRITES & held_count() = 0 & reads_taken = NREADS
    & arriving = PORTS & forall p: port_index do !offers[p] endforall
    & forall i: read_stage do !reads[i].valid endforall
    & forall e: entry_index do entries[e].state = E_FREE endforall;
