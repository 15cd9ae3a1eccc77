-- Fences and replay of one VOQ across two uplinks and the packet path.

-- The drain and the queue table of one VOQ, one read side per output, and the
-- schedule, circuits, starvation and handback as the environment. Frames of
-- one flow arrive numbered 1, 2, 3. Dispatch and restore are single
-- transfers; the read side talks to the drain through ordered channels.

const
  NUM_FRAMES : 3;
  DISP_MAX : 2;
  CHAN_DEPTH : 5;

type
  frame_t : 0..NUM_FRAMES;       -- 0 is no frame
  server_t : enum { UPLINK0, UPLINK1, PACKET };
  assign_t : enum { ROW_NONE, ROW_UPLINK0, ROW_UPLINK1 };
  path_t : enum { PATH_CIRCUIT, PATH_PACKET };
  window_t : enum { WIN_CLOSED, WIN_OPEN, WIN_CLOSING, WIN_REWIND };
  left_t : enum { LEFT_NONE, LEFT_FULL, LEFT_TRUNC };
  kind_t : enum { MSG_START_OK, MSG_CLOSE, MSG_CLOSE_DONE,
                  MSG_START, MSG_RETIRE, MSG_CLOSE_ACK };
  msg_t : record
    kind : kind_t;
    frame : frame_t;
    trunc : boolean;
  end;
  chan_t : record
    msgs : array [0..CHAN_DEPTH - 1] of msg_t;
    count : 0..CHAN_DEPTH;
  end;
  entry_t : record
    frame : frame_t;
    started : boolean;
  end;

var
  -- queue table
  voq : array [0..NUM_FRAMES - 1] of frame_t;
  voq_count : 0..NUM_FRAMES;
  arrived : frame_t;

  -- drain, per output
  window : array [server_t] of window_t;
  list : array [server_t] of array [0..DISP_MAX - 1] of entry_t;
  list_count : array [server_t] of 0..DISP_MAX;
  permitted : array [server_t] of frame_t;
  reopen : array [server_t] of boolean;
  opened : array [server_t] of boolean;
  path : path_t;
  assigned : assign_t;
  handback : boolean;
  handback_row : assign_t;
  handback_slot : boolean;       -- the slot that takes the row back has begun

  -- read side, per output
  rd_queue : array [server_t] of array [0..DISP_MAX - 1] of frame_t;
  rd_count : array [server_t] of 0..DISP_MAX;
  rd_busy : array [server_t] of frame_t;
  rd_permit : array [server_t] of frame_t;
  rd_closing : array [server_t] of boolean;
  rd_acked : array [server_t] of boolean;

  -- channels
  to_rd : array [server_t] of chan_t;
  to_drn : array [server_t] of chan_t;

  -- departures and the quiet phase
  left : array [1..NUM_FRAMES] of left_t;
  calm : boolean;

-- CHANNELS

procedure send(var c : chan_t; kind : kind_t; frame : frame_t; trunc : boolean);
begin
  assert c.count < CHAN_DEPTH "channel overflow";
  c.msgs[c.count].kind := kind;
  c.msgs[c.count].frame := frame;
  c.msgs[c.count].trunc := trunc;
  c.count := c.count + 1;
end;

procedure pop(var c : chan_t);
begin
  for i := 0 to CHAN_DEPTH - 2 do
    if i + 1 < c.count then
      c.msgs[i] := c.msgs[i + 1];
    end;
  end;
  undefine c.msgs[c.count - 1];
  c.count := c.count - 1;
end;

-- HELPERS

function uplink_row(s : server_t) : assign_t;
begin
  if s = UPLINK0 then
    return ROW_UPLINK0;
  elsif s = UPLINK1 then
    return ROW_UPLINK1;
  end;
  return ROW_NONE;
end;

function row_server(a : assign_t) : server_t;
begin
  if a = ROW_UPLINK0 then
    return UPLINK0;
  end;
  return UPLINK1;
end;

function others_hold(s : server_t) : boolean;
begin
  return exists t : server_t do t != s & list_count[t] > 0 end;
end;

function first_unstarted(s : server_t) : 0..DISP_MAX;
var
  index : 0..DISP_MAX;
begin
  index := list_count[s];
  for i := DISP_MAX - 1 to 0 by -1 do
    if i < list_count[s] then
      if !list[s][i].started then
        index := i;
      end;
    end;
  end;
  return index;
end;

function has_unstarted(s : server_t) : boolean;
begin
  return first_unstarted(s) < list_count[s];
end;

function in_voq(f : frame_t) : 0..1;
begin
  return (exists i : 0..NUM_FRAMES - 1 do i < voq_count & voq[i] = f end) ? 1 : 0;
end;

function in_lists(f : frame_t) : 0..3;
var
  n : 0..3;
begin
  n := 0;
  for s : server_t do
    for i := 0 to DISP_MAX - 1 do
      if i < list_count[s] then
        if list[s][i].frame = f then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function all_left() : boolean;
begin
  return arrived = NUM_FRAMES & forall f : 1..NUM_FRAMES do left[f] != LEFT_NONE end;
end;

procedure remove_oldest(s : server_t);
begin
  for i := 0 to DISP_MAX - 2 do
    if i + 1 < list_count[s] then
      list[s][i] := list[s][i + 1];
    end;
  end;
  undefine list[s][list_count[s] - 1];
  list_count[s] := list_count[s] - 1;
end;

procedure start_close(s : server_t; trunc : boolean; again : boolean);
begin
  window[s] := WIN_CLOSING;
  permitted[s] := 0;
  reopen[s] := again;
  send(to_rd[s], MSG_CLOSE, 0, trunc);
end;

-- The server that may dispatch from the VOQ now, by path bit and fences.
function may_dispatch(s : server_t) : boolean;
begin
  if window[s] != WIN_OPEN | list_count[s] = DISP_MAX | voq_count = 0 | others_hold(s) then
    return false;
  end;
  if s = PACKET then
    return path = PATH_PACKET & !handback;
  end;
  return path = PATH_CIRCUIT & assigned = uplink_row(s);
end;

function server_available() : boolean;
begin
  if path = PATH_PACKET then
    return !handback & window[PACKET] = WIN_OPEN;
  end;
  if assigned = ROW_NONE then
    return false;
  end;
  return window[row_server(assigned)] = WIN_OPEN
         | (window[row_server(assigned)] = WIN_CLOSED & !opened[row_server(assigned)]);
end;

startstate "reset"
begin
  undefine voq;
  voq_count := 0;
  arrived := 0;
  for s : server_t do
    window[s] := (s = PACKET) ? WIN_OPEN : WIN_CLOSED;
    undefine list[s];
    list_count[s] := 0;
    permitted[s] := 0;
    reopen[s] := false;
    opened[s] := false;
    undefine rd_queue[s];
    rd_count[s] := 0;
    rd_busy[s] := 0;
    rd_permit[s] := 0;
    rd_closing[s] := false;
    rd_acked[s] := false;
    undefine to_rd[s].msgs;
    to_rd[s].count := 0;
    undefine to_drn[s].msgs;
    to_drn[s].count := 0;
  end;
  path := PATH_CIRCUIT;
  assigned := ROW_NONE;
  handback := false;
  handback_row := ROW_NONE;
  handback_slot := false;
  for f : 1..NUM_FRAMES do
    left[f] := LEFT_NONE;
  end;
  calm := false;
end;

-- INGRESS

rule "frame arrives"
  arrived < NUM_FRAMES
==>
begin
  arrived := arrived + 1;
  voq[voq_count] := arrived;
  voq_count := voq_count + 1;
end;

ruleset s : server_t do

  -- DRAIN

  rule "dispatch"
    may_dispatch(s)
  ==>
  var
    f : frame_t;
  begin
    f := voq[0];
    for i := 0 to NUM_FRAMES - 2 do
      if i + 1 < voq_count then
        voq[i] := voq[i + 1];
      end;
    end;
    undefine voq[voq_count - 1];
    voq_count := voq_count - 1;
    list[s][list_count[s]].frame := f;
    list[s][list_count[s]].started := false;
    list_count[s] := list_count[s] + 1;
    -- the walker queue of the output
    rd_queue[s][rd_count[s]] := f;
    rd_count[s] := rd_count[s] + 1;
  end;

  rule "start permission"
    window[s] = WIN_OPEN & permitted[s] = 0 & has_unstarted(s)
    & (s = PACKET | assigned = uplink_row(s))
  ==>
  begin
    permitted[s] := list[s][first_unstarted(s)].frame;
    send(to_rd[s], MSG_START_OK, permitted[s], false);
  end;

  rule "restore newest"
    window[s] = WIN_REWIND & list_count[s] > 0
  ==>
  var
    f : frame_t;
  begin
    assert !list[s][list_count[s] - 1].started "restore of a started frame";
    f := list[s][list_count[s] - 1].frame;
    undefine list[s][list_count[s] - 1];
    list_count[s] := list_count[s] - 1;
    for i := NUM_FRAMES - 1 to 1 by -1 do
      if i <= voq_count then
        voq[i] := voq[i - 1];
      end;
    end;
    voq[0] := f;
    voq_count := voq_count + 1;
  end;

  rule "rewind done"
    window[s] = WIN_REWIND & list_count[s] = 0
  ==>
  begin
    if s = PACKET | (reopen[s] & assigned = uplink_row(s)) then
      window[s] := WIN_OPEN;
    else
      window[s] := WIN_CLOSED;
    end;
    reopen[s] := false;
  end;

  rule "drain receives"
    to_drn[s].count > 0
  ==>
  var
    m : msg_t;
    k : 0..DISP_MAX;
  begin
    m := to_drn[s].msgs[0];
    pop(to_drn[s]);
    switch m.kind
    case MSG_START:
      if window[s] != WIN_OPEN & window[s] != WIN_CLOSING then
        error "start in a window that cannot start";
      end;
      k := first_unstarted(s);
      if k = list_count[s] then
        error "start with nothing unstarted";
      end;
      if list[s][k].frame != m.frame then
        error "start out of list order";
      end;
      list[s][k].started := true;
      if permitted[s] = m.frame then
        permitted[s] := 0;
      end;
    case MSG_RETIRE:
      if window[s] != WIN_OPEN & window[s] != WIN_CLOSING then
        error "retire in a window that holds no started frame";
      end;
      if list_count[s] = 0 then
        error "retire with an empty list";
      end;
      if list[s][0].frame != m.frame | !list[s][0].started then
        error "retire of a frame that is not the oldest started";
      end;
      remove_oldest(s);
    case MSG_CLOSE_ACK:
      if window[s] != WIN_CLOSING then
        error "close acknowledge without a close";
      end;
      if list_count[s] > 0 then
        if list[s][0].started then
          error "acknowledge while a started frame has not retired";
        end;
      end;
      window[s] := WIN_REWIND;
      send(to_rd[s], MSG_CLOSE_DONE, 0, false);
    else
      error "message the drain does not take";
    end;
  end;

  -- READ SIDE

  rule "first beat"
    rd_busy[s] = 0 & !rd_closing[s] & rd_permit[s] != 0 & rd_count[s] > 0
    & rd_queue[s][0] = rd_permit[s]
  ==>
  var
    f : frame_t;
  begin
    f := rd_queue[s][0];
    for g : 1..NUM_FRAMES do
      if g < f & left[g] = LEFT_NONE then
        error "frame starts ahead of an earlier frame of its flow";
      end;
    end;
    assert !exists t : server_t do t != s & rd_busy[t] != 0 end "two outputs send the VOQ at once";
    for i := 0 to DISP_MAX - 2 do
      if i + 1 < rd_count[s] then
        rd_queue[s][i] := rd_queue[s][i + 1];
      end;
    end;
    undefine rd_queue[s][rd_count[s] - 1];
    rd_count[s] := rd_count[s] - 1;
    rd_permit[s] := 0;
    rd_busy[s] := f;
    send(to_drn[s], MSG_START, f, false);
  end;

  rule "last beat"
    rd_busy[s] != 0
  ==>
  begin
    assert left[rd_busy[s]] = LEFT_NONE "frame leaves twice";
    left[rd_busy[s]] := LEFT_FULL;
    send(to_drn[s], MSG_RETIRE, rd_busy[s], false);
    rd_busy[s] := 0;
  end;

  rule "close acknowledge"
    rd_closing[s] & !rd_acked[s] & rd_busy[s] = 0
  ==>
  begin
    rd_acked[s] := true;
    send(to_drn[s], MSG_CLOSE_ACK, 0, false);
  end;

  rule "read side receives"
    to_rd[s].count > 0
  ==>
  var
    m : msg_t;
  begin
    m := to_rd[s].msgs[0];
    pop(to_rd[s]);
    switch m.kind
    case MSG_START_OK:
      if rd_closing[s] | rd_permit[s] != 0 then
        error "start permission while closing or already permitted";
      end;
      rd_permit[s] := m.frame;
    case MSG_CLOSE:
      if rd_closing[s] then
        error "close while closing";
      end;
      rd_closing[s] := true;
      rd_permit[s] := 0;
      -- every request of a frame that has not started is dropped
      undefine rd_queue[s];
      rd_count[s] := 0;
      if rd_busy[s] != 0 & m.trunc then
        assert left[rd_busy[s]] = LEFT_NONE "frame leaves twice";
        left[rd_busy[s]] := LEFT_TRUNC;
        send(to_drn[s], MSG_RETIRE, rd_busy[s], false);
        rd_busy[s] := 0;
      end;
    case MSG_CLOSE_DONE:
      if !rd_closing[s] | !rd_acked[s] then
        error "close released before its acknowledge";
      end;
      rd_closing[s] := false;
      rd_acked[s] := false;
    else
      error "message the read side does not take";
    end;
  end;
end;

-- SCHEDULE AND CIRCUITS

ruleset u : server_t do
  rule "circuit ready"
    u != PACKET & assigned = uplink_row(u) & !opened[u] & window[u] = WIN_CLOSED
  ==>
  begin
    window[u] := WIN_OPEN;
    opened[u] := true;
  end;

  rule "circuit down or deadline"
    !calm & u != PACKET & window[u] = WIN_OPEN
  ==>
  begin
    start_close(u, true, false);
  end;

  rule "reselect after a frame stops fitting"
    !calm & u != PACKET & window[u] = WIN_OPEN & has_unstarted(u)
  ==>
  begin
    start_close(u, false, true);
  end;
end;

ruleset a : assign_t do
  rule "slot boundary"
    !calm & (!handback | a = handback_row)
  ==>
  begin
    for u : server_t do
      if u != PACKET then
        if window[u] = WIN_OPEN then
          start_close(u, true, false);
        end;
        reopen[u] := false;
        opened[u] := false;
      end;
    end;
    assigned := a;
  end;

  rule "handback starts"
    !calm & a != ROW_NONE & path = PATH_PACKET & !handback
  ==>
  begin
    handback := true;
    handback_row := a;
    if window[PACKET] = WIN_OPEN & has_unstarted(PACKET) then
      start_close(PACKET, false, false);
    end;
  end;
end;

rule "handback completes"
  handback & handback_slot & assigned = handback_row & window[row_server(assigned)] = WIN_OPEN
  & list_count[PACKET] = 0 & window[PACKET] = WIN_OPEN
==>
begin
  path := PATH_CIRCUIT;
  handback := false;
  handback_slot := false;
  handback_row := ROW_NONE;
end;

rule "starvation move"
  !calm & path = PATH_CIRCUIT & voq_count > 0 & assigned = ROW_NONE
  & list_count[UPLINK0] = 0 & list_count[UPLINK1] = 0
==>
begin
  path := PATH_PACKET;
end;

-- From here on nothing closes and the schedule holds, so every frame must leave.
rule "quiet from here on"
  !calm & server_available()
==>
begin
  calm := true;
end;

rule "all frames left"
  calm & all_left()
==>
begin
end;

-- INVARIANTS

invariant "ownership: one output holds frames of the VOQ"
  forall s : server_t do
    forall t : server_t do
      (s != t & list_count[s] > 0) -> list_count[t] = 0
    end
  end;

invariant "ownership: one output sends the VOQ"
  forall s : server_t do
    forall t : server_t do
      (s != t & rd_busy[s] != 0) -> rd_busy[t] = 0
    end
  end;

invariant "data: every frame is queued, dispatched or gone, once"
  forall f : 1..NUM_FRAMES do
    (f <= arrived & left[f] = LEFT_NONE) -> in_voq(f) + in_lists(f) = 1
  end
  & forall f : 1..NUM_FRAMES do
    (left[f] != LEFT_NONE) -> (in_voq(f) = 0 & in_lists(f) <= 1)
  end
  & forall f : 1..NUM_FRAMES do
    f > arrived -> (in_voq(f) + in_lists(f) = 0 & left[f] = LEFT_NONE)
  end;

invariant "order: the VOQ holds its frames in arrival order"
  forall i : 0..NUM_FRAMES - 2 do
    i + 1 < voq_count -> voq[i] < voq[i + 1]
  end;
