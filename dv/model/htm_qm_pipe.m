-- Queue manager table pipeline, cycle by cycle, for one VOQ.

-- One VOQ entry, two enqueue lanes in every cycle, one output that dispatches
-- in any cycle and restores, and one frame-link bank shared with the fetches
-- of other outputs. Descriptors stand for a frame's first cell and are reused
-- as soon as they are freed. The VOQ is two interleaved frame chains: the link
-- entry of a frame names the frame two behind it.

const
  NUM_DESC : 3;                  -- frames in the model, including dispatched ones
  DISP_MAX : 2;                  -- dispatched and not retired or restored
  WQ_DEPTH : 8;                  -- frame-link write queue
  WQ_HIGH : 1;                   -- enqueue and restore ready fall above this
  NUM_LANES : 2;

type
  slot_t : scalarset(NUM_DESC);
  lane_t : 0..NUM_LANES - 1;
  fetch_t : enum { FETCH_IDLE, FETCH_ISSUE, FETCH_WAIT, FETCH_FLIGHT };
  mode_t : enum { MODE_DISPATCH, MODE_REWIND };
  write_t : record
    addr : slot_t;
    data : slot_t;
  end;

var
  -- VOQ entry
  head_valid : boolean;
  head : slot_t;
  next_valid : boolean;
  next_ready : boolean;
  next : slot_t;
  tail : slot_t;
  pretail : slot_t;

  -- frame-link bank
  link_ram : array [slot_t] of slot_t;
  write_reg : array [0..2] of write_t;
  write_reg_count : 0..3;
  write_queue : array [0..WQ_DEPTH - 1] of write_t;
  write_count : 0..WQ_DEPTH;

  -- fetch lane of the output
  fetch : fetch_t;
  fetch_addr : slot_t;
  fetch_data : slot_t;

  -- ready flops
  disp_ready : boolean;
  enq_ready : boolean;

  -- reference FIFO and the output's dispatched frames
  ref_queue : array [0..NUM_DESC - 1] of slot_t;
  ref_count : 0..NUM_DESC;
  disp_list : array [0..DISP_MAX - 1] of slot_t;
  disp_count : 0..DISP_MAX;
  mode : mode_t;
  in_use : array [slot_t] of boolean;

-- WRITE PIPELINE

procedure push_write(addr : slot_t; data : slot_t);
begin
  assert write_reg_count < 3 "write register overflow";
  write_reg[write_reg_count].addr := addr;
  write_reg[write_reg_count].data := data;
  write_reg_count := write_reg_count + 1;
end;

-- The youngest write to an entry still in the write queue.
procedure find_queued(addr : slot_t; var found : boolean; var value : slot_t);
begin
  found := false;
  for i := 0 to WQ_DEPTH - 1 do
    if i < write_count then
      if write_queue[i].addr = addr then
        found := true;
        value := write_queue[i].data;
      end;
    end;
  end;
end;

-- The bank read forwards the youngest queued write, not the write register.
function bank_read(addr : slot_t) : slot_t;
var
  found : boolean;
  value : slot_t;
begin
  find_queued(addr, found, value);
  if found then
    return value;
  end;
  assert !isundefined(link_ram[addr]) "fetch of a link entry never written";
  return link_ram[addr];
end;

-- Whether an entry will hold a value once every write has landed.
function links_to(addr : slot_t; data : slot_t) : boolean;
var
  found : boolean;
  value : slot_t;
begin
  find_queued(addr, found, value);
  for i := 0 to 2 do
    if i < write_reg_count then
      if write_reg[i].addr = addr then
        found := true;
        value := write_reg[i].data;
      end;
    end;
  end;
  if found then
    return value = data;
  end;
  if isundefined(link_ram[addr]) then
    return false;
  end;
  return link_ram[addr] = data;
end;

-- TABLE OPERATIONS

-- A descriptor into an empty VOQ becomes its head and tail.
procedure start_queue(d : slot_t);
begin
  head_valid := true;
  head := d;
  tail := d;
  next_valid := false;
  undefine next;
  undefine pretail;
end;

procedure enqueue(d : slot_t);
begin
  if head_valid then
    if next_valid then
      push_write(pretail, d);
    else
      next := d;
      next_valid := true;
      next_ready := true;
    end;
    pretail := tail;
    tail := d;
  else
    start_queue(d);
  end;
end;

-- The restored frame takes the head's place in the interleaving. Ready keeps
-- restores away from a VOQ with a fetch out, so the frame behind the head is
-- held.
procedure restore(d : slot_t);
begin
  assert fetch = FETCH_IDLE "restore with a fetch out";
  if head_valid then
    if next_valid then
      assert next_ready "restore of a VOQ whose next frame is being fetched";
      push_write(d, next);
    else
      pretail := d;
    end;
    next := head;
    next_valid := true;
    next_ready := true;
    head := d;
  else
    start_queue(d);
  end;
end;

procedure dequeue();
var
  third : boolean;
begin
  assert head_valid "dequeue of an empty VOQ";
  if next_valid then
    assert next_ready "dequeue of a descriptor still being fetched";
    third := head != pretail;
    if third then
      assert fetch = FETCH_IDLE "second fetch while one is out";
      fetch := FETCH_ISSUE;
      fetch_addr := head;
    end;
    head := next;
    if third then
      next_ready := false;
      undefine next;
    else
      next_valid := false;
      undefine next;
      undefine pretail;
    end;
  else
    head_valid := false;
    undefine head;
    undefine tail;
    undefine pretail;
  end;
end;

-- REFERENCE

procedure ref_push_back(d : slot_t);
begin
  ref_queue[ref_count] := d;
  ref_count := ref_count + 1;
end;

procedure ref_push_front(d : slot_t);
begin
  for i := NUM_DESC - 1 to 1 by -1 do
    if i <= ref_count then
      ref_queue[i] := ref_queue[i - 1];
    end;
  end;
  ref_queue[0] := d;
  ref_count := ref_count + 1;
end;

procedure ref_pop_front();
begin
  for i := 0 to NUM_DESC - 2 do
    if i + 1 < ref_count then
      ref_queue[i] := ref_queue[i + 1];
    end;
  end;
  undefine ref_queue[ref_count - 1];
  ref_count := ref_count - 1;
end;

startstate "reset"
begin
  head_valid := false;
  next_valid := false;
  next_ready := false;
  undefine head;
  undefine next;
  undefine tail;
  undefine pretail;
  undefine link_ram;
  undefine write_reg;
  write_reg_count := 0;
  undefine write_queue;
  write_count := 0;
  fetch := FETCH_IDLE;
  undefine fetch_addr;
  undefine fetch_data;
  disp_ready := true;
  enq_ready := true;
  undefine ref_queue;
  ref_count := 0;
  undefine disp_list;
  disp_count := 0;
  mode := MODE_DISPATCH;
  for d : slot_t do
    in_use[d] := false;
  end;
end;

-- ONE CYCLE
-- enq0, enq1: descriptors enqueued on the two lanes; deq: dispatch;
-- rst: restore the newest dispatched frame; busy: another output's fetch
-- holds the bank; close: the output closes and rewinds; retire: the oldest
-- dispatched frame ends and its descriptor is freed.

-- A frame's link entry is read after its dispatch. The frame's walk and the
-- read of its cells outlast the longest wait of that read for the bank, so its
-- first cell is never freed and reused while the read is out.
function fetches(d : slot_t) : boolean;
begin
  if fetch = FETCH_IDLE then
    return false;
  end;
  return fetch_addr = d;
end;

function inputs_ok(deq : boolean; rst : boolean; busy : boolean; close : boolean;
                   retire : boolean) : boolean;
begin
  return (!deq | (mode = MODE_DISPATCH & disp_ready & head_valid & disp_count < DISP_MAX))
         & (!rst | (mode = MODE_REWIND & enq_ready & disp_count > 0 & fetch = FETCH_IDLE))
         & (!close | (mode = MODE_DISPATCH & disp_count > 0 & !deq))
         & (!retire | (mode = MODE_DISPATCH & disp_count > 0 & !close & !fetches(disp_list[0])))
         & (!busy | fetch != FETCH_IDLE | write_count > 0);
end;

procedure cycle(enqs : 0..NUM_LANES; enq0 : slot_t; enq1 : slot_t; deq : boolean;
                rst : boolean; busy : boolean; close : boolean; retire : boolean);
var
  out : slot_t;
  gone : slot_t;
  read_now : boolean;
begin
  -- The drain takes the cycle after a dispatch as showing every frame that stood behind the
  -- dispatched head, from the table or from a fetch returning in the dispatch cycle.
  if deq then
    assert !next_valid | next_ready | fetch = FETCH_FLIGHT
      "dispatch while the frame behind the head is hidden from the view";
  end;

  -- returning fetch first
  if fetch = FETCH_FLIGHT then
    assert next_valid & !next_ready "fetch returns to a slot that is ready";
    next := fetch_data;
    next_ready := true;
    fetch := FETCH_IDLE;
    undefine fetch_addr;
    undefine fetch_data;
  end;

  -- bank port: a fetch is issued the cycle after its dequeue
  read_now := false;
  if (fetch = FETCH_ISSUE | fetch = FETCH_WAIT) then
    if busy then
      fetch := FETCH_WAIT;
    else
      fetch_data := bank_read(fetch_addr);
      fetch := FETCH_FLIGHT;
      read_now := true;
    end;
  end;
  if !read_now & !busy & write_count > 0 then
    link_ram[write_queue[0].addr] := write_queue[0].data;
    for i := 0 to WQ_DEPTH - 2 do
      if i + 1 < write_count then
        write_queue[i] := write_queue[i + 1];
      end;
    end;
    undefine write_queue[write_count - 1];
    write_count := write_count - 1;
  end;

  -- registered writes enter the queue
  for i := 0 to 2 do
    if i < write_reg_count then
      assert write_count < WQ_DEPTH "frame-link write queue overflow";
      write_queue[write_count] := write_reg[i];
      write_count := write_count + 1;
    end;
  end;
  undefine write_reg;
  write_reg_count := 0;

  -- dequeue
  if deq then
    out := head;
    assert ref_count > 0 & out = ref_queue[0] "dispatched descriptor is not the FIFO head";
    dequeue();
    ref_pop_front();
    disp_list[disp_count] := out;
    disp_count := disp_count + 1;
  end;

  -- restore
  if rst then
    gone := disp_list[disp_count - 1];
    undefine disp_list[disp_count - 1];
    disp_count := disp_count - 1;
    restore(gone);
    ref_push_front(gone);
  end;

  -- enqueues in lane order
  if enqs >= 1 then
    in_use[enq0] := true;
    enqueue(enq0);
    ref_push_back(enq0);
  end;
  if enqs >= 2 then
    in_use[enq1] := true;
    enqueue(enq1);
    ref_push_back(enq1);
  end;

  -- output side
  if close then
    mode := MODE_REWIND;
  end;
  if retire then
    gone := disp_list[0];
    for i := 0 to DISP_MAX - 2 do
      if i + 1 < disp_count then
        disp_list[i] := disp_list[i + 1];
      end;
    end;
    undefine disp_list[disp_count - 1];
    disp_count := disp_count - 1;
    in_use[gone] := false;
    undefine link_ram[gone];
  end;
  if mode = MODE_REWIND & disp_count = 0 then
    mode := MODE_DISPATCH;
  end;

  -- ready flops for the next cycle
  disp_ready := fetch = FETCH_IDLE | fetch = FETCH_FLIGHT;
  enq_ready := write_count <= WQ_HIGH;
end;

ruleset deq : boolean; rst : boolean; busy : boolean; close : boolean; retire : boolean do
  rule "cycle, no enqueue"
    inputs_ok(deq, rst, busy, close, retire)
  ==>
  var
    none : slot_t;
  begin
    undefine none;
    cycle(0, none, none, deq, rst, busy, close, retire);
  end;

  ruleset enq0 : slot_t do
    rule "cycle, one enqueue"
      enq_ready & !in_use[enq0] & inputs_ok(deq, rst, busy, close, retire)
    ==>
    begin
      cycle(1, enq0, enq0, deq, rst, busy, close, retire);
    end;

    ruleset enq1 : slot_t do
      rule "cycle, two enqueues"
        enq_ready & !in_use[enq0] & !in_use[enq1] & enq0 != enq1
        & inputs_ok(deq, rst, busy, close, retire)
      ==>
      begin
        cycle(2, enq0, enq1, deq, rst, busy, close, retire);
      end;
    end;
  end;
end;

-- INVARIANTS

invariant "table matches the reference FIFO"
  head_valid = (ref_count > 0)
  & (head_valid -> (head = ref_queue[0] & tail = ref_queue[ref_count - 1]))
  & (next_valid = (ref_count >= 2))
  & ((next_valid & next_ready) -> next = ref_queue[1])
  & ((ref_count >= 2) -> pretail = ref_queue[ref_count - 2]);

invariant "every frame but the last two links to the one two behind it"
  forall i : 0..NUM_DESC - 3 do
    i + 2 < ref_count -> links_to(ref_queue[i], ref_queue[i + 2])
  end;

invariant "a slot that is not ready has a fetch out"
  (next_valid & !next_ready) -> fetch != FETCH_IDLE;

invariant "a fetch in flight carries the frame behind the head"
  fetch = FETCH_FLIGHT -> (next_valid & !next_ready & fetch_data = ref_queue[1]);

invariant "a fetch waiting for the bank reads the entry of the frame two ahead of the next"
  (fetch = FETCH_ISSUE | fetch = FETCH_WAIT) -> (next_valid & !next_ready
    & links_to(fetch_addr, ref_queue[1]));

invariant "no descriptor lost or duplicated"
  forall d : slot_t do
    in_use[d] = ((exists i : 0..NUM_DESC - 1 do i < ref_count & ref_queue[i] = d end)
                 | (exists j : 0..DISP_MAX - 1 do j < disp_count & disp_list[j] = d end))
  end
  & forall i : 0..NUM_DESC - 1 do
      forall j : 0..NUM_DESC - 1 do
        (i < j & j < ref_count) -> ref_queue[i] != ref_queue[j]
      end
    end;

liveness "the VOQ can drain" ref_count = 0 & disp_count = 0;
