-- Fitzroy-PSN stream admission, pause and done protocol

const
  NUM_NODES: 2;
  NUM_STREAMS: 2;
  QUEUE_DEPTH: 8;
  RESP_DEPTH: 3;
  DATA_PACKETS: 2;
  BUDGET_MAX: 3;
  BUDGET_CHANGES: 2;
  AGE_LIMIT: 1;

  -- stream 0 scans nodes 0 and 1, stream 1 runs MBIST on node 1
  SCAN: 0;
  MBIST: 1;

type
  node_t: 0..NUM_NODES-1;
  stream_t: 0..NUM_STREAMS-1;
  budget_t: 0..BUDGET_MAX;
  count_t: 0..NUM_NODES;
  data_count_t: 0..DATA_PACKETS;

  gov_state_t: enum { G_CLOSED, G_QUEUED, G_ADMITTED, G_PAUSING, G_PAUSED, G_DONE, G_ERROR };
  node_state_t: enum { N_IDLE, N_RUN, N_PAUSED, N_DONE };
  marker_t: enum { M_SETUP, M_DATA, M_PAUSE, M_RESUME, M_END, M_ABORT };
  resp_kind_t: enum { R_DONE, R_PAUSED };

  message_t: record
    kind: marker_t;
    stream: stream_t;
  end;

  response_t: record
    kind: resp_kind_t;
    stream: stream_t;
  end;

  gov_stream_t: record
    state: gov_state_t;
    held: boolean;
    done_left: count_t;
    answer_left: count_t;
    end_injected: boolean;
    passed: 0..AGE_LIMIT;
  end;

  sched_stream_t: record
    setup_sent: boolean;
    data_sent: data_count_t;
    end_picked: boolean;
    pause_sent: boolean;
    resume_wanted: boolean;
    abort_wanted: boolean;
    abort_sent: boolean;
  end;

  node_t_state: record
    harvested: boolean;
    state: array[stream_t] of node_state_t;
    end_seen: array[stream_t] of boolean;
    count: 0..QUEUE_DEPTH;
    queue: array[0..QUEUE_DEPTH-1] of message_t;
    resp_count: 0..RESP_DEPTH;
    resp: array[0..RESP_DEPTH-1] of response_t;
  end;

var
  target: budget_t;
  live: budget_t;
  changes_left: 0..BUDGET_CHANGES;
  first_open: stream_t;
  any_open: boolean;
  gov: array[stream_t] of gov_stream_t;
  sched: array[stream_t] of sched_stream_t;
  nodes: array[node_t] of node_t_state;

-- Stream table
function weight(s: stream_t): budget_t;
begin
  if s = SCAN then return 2; endif;
  return 3;
end;

function in_set(s: stream_t; n: node_t): boolean;
begin
  if s = SCAN then return true; endif;
  return n = 1;
end;

function set_size(s: stream_t): count_t;
begin
  if s = SCAN then return 2; endif;
  return 1;
end;

function older(a: stream_t; b: stream_t): boolean;
begin
  return a != b & a = first_open;
end;

-- Budget totals
function charged(s: stream_t): boolean;
begin
  return gov[s].state = G_ADMITTED | (gov[s].state = G_ERROR & gov[s].held);
end;

function admitted_total(): 0..6;
var total: 0..6;
begin
  total := 0;
  for s: stream_t do
    if charged(s) then total := total + weight(s); endif;
  endfor;
  return total;
end;

function pausing_total(): 0..6;
var total: 0..6;
begin
  total := 0;
  for s: stream_t do
    if gov[s].state = G_PAUSING then total := total + weight(s); endif;
  endfor;
  return total;
end;

-- Tiles held by a stream that is charged, pausing or paused
function holds_tiles(s: stream_t): boolean;
begin
  return charged(s) | gov[s].state = G_PAUSING | gov[s].state = G_PAUSED;
end;

function tiles_free(s: stream_t): boolean;
begin
  for o: stream_t do
    if o != s & holds_tiles(o) then
      for n: node_t do
        if in_set(s, n) & in_set(o, n) then return false; endif;
      endfor;
    endif;
  endfor;
  return true;
end;

function tiles_held_by_paused(s: stream_t): boolean;
begin
  for o: stream_t do
    if o != s & gov[o].state = G_PAUSED then
      for n: node_t do
        if in_set(s, n) & in_set(o, n) then return true; endif;
      endfor;
    endif;
  endfor;
  return false;
end;

function pending(): boolean;
begin
  return target < live;
end;

-- A scan stream whose end marker is out is never paused
function pausable(s: stream_t): boolean;
begin
  return gov[s].state = G_ADMITTED & (s = MBIST | !gov[s].end_injected);
end;

-- A paused stream over the live budget is skipped and does not block
function resumable(s: stream_t): boolean;
begin
  return gov[s].state = G_PAUSED & weight(s) <= live;
end;

function any_resumable(): boolean;
begin
  for s: stream_t do
    if resumable(s) then return true; endif;
  endfor;
  return false;
end;

function aged(s: stream_t): boolean;
begin
  return gov[s].state = G_QUEUED & gov[s].passed = AGE_LIMIT;
end;

function flagged(s: stream_t): boolean;
begin
  return aged(s) & (weight(s) > live | tiles_held_by_paused(s));
end;

-- An aged stream that is not flagged holds back every younger stream
function blocked_by_aged(s: stream_t): boolean;
begin
  for o: stream_t do
    if older(o, s) & aged(o) & !flagged(o) then return true; endif;
  endfor;
  return false;
end;

-- Message queues
procedure send(n: node_t; k: marker_t; s: stream_t);
begin
  if nodes[n].count = QUEUE_DEPTH then
    error "node input queue overflow";
  endif;
  nodes[n].queue[nodes[n].count].kind := k;
  nodes[n].queue[nodes[n].count].stream := s;
  nodes[n].count := nodes[n].count + 1;
end;

procedure multicast(k: marker_t; s: stream_t);
begin
  for n: node_t do
    if in_set(s, n) then send(n, k, s); endif;
  endfor;
end;

procedure pop(n: node_t);
begin
  for i: 0..QUEUE_DEPTH-2 do
    if i + 1 < nodes[n].count then
      nodes[n].queue[i] := nodes[n].queue[i + 1];
    endif;
  endfor;
  nodes[n].count := nodes[n].count - 1;
  undefine nodes[n].queue[nodes[n].count];
end;

procedure respond(n: node_t; k: resp_kind_t; s: stream_t);
begin
  if nodes[n].resp_count = RESP_DEPTH then
    error "response queue overflow";
  endif;
  nodes[n].resp[nodes[n].resp_count].kind := k;
  nodes[n].resp[nodes[n].resp_count].stream := s;
  nodes[n].resp_count := nodes[n].resp_count + 1;
end;

procedure pop_resp(n: node_t);
begin
  for i: 0..RESP_DEPTH-2 do
    if i + 1 < nodes[n].resp_count then
      nodes[n].resp[i] := nodes[n].resp[i + 1];
    endif;
  endfor;
  nodes[n].resp_count := nodes[n].resp_count - 1;
  undefine nodes[n].resp[nodes[n].resp_count];
end;

procedure reset_all();
begin
  target := BUDGET_MAX;
  live := BUDGET_MAX;
  changes_left := BUDGET_CHANGES;
  any_open := false;
  undefine first_open;
  for s: stream_t do
    gov[s].state := G_CLOSED;
    gov[s].held := false;
    gov[s].done_left := 0;
    gov[s].answer_left := 0;
    gov[s].end_injected := false;
    gov[s].passed := 0;
    sched[s].setup_sent := false;
    sched[s].data_sent := 0;
    sched[s].end_picked := false;
    sched[s].pause_sent := false;
    sched[s].resume_wanted := false;
    sched[s].abort_wanted := false;
    sched[s].abort_sent := false;
  endfor;
  for n: node_t do
    for s: stream_t do
      nodes[n].state[s] := N_IDLE;
      nodes[n].end_seen[s] := false;
    endfor;
    nodes[n].count := 0;
    nodes[n].resp_count := 0;
    undefine nodes[n].queue;
    undefine nodes[n].resp;
  endfor;
end;

-- Start: node 0 may be harvested
ruleset h: boolean do
startstate "start"
  reset_all();
  nodes[0].harvested := h;
  nodes[1].harvested := false;
end;
endruleset;

-- Tester opens a stream
ruleset s: stream_t do
rule "open"
  gov[s].state = G_CLOSED
==>
  gov[s].state := G_QUEUED;
  if !any_open then
    any_open := true;
    first_open := s;
  endif;
end;
endruleset;

-- Budget register written. A raise takes effect at once.
ruleset b: budget_t do
rule "budget written"
  changes_left > 0 & b != target & b > 0
==>
  target := b;
  changes_left := changes_left - 1;
  if target >= live then live := target; endif;
end;
endruleset;

-- The tester restores the full budget after its changes
rule "budget restored"
  changes_left = 0 & target != BUDGET_MAX
==>
  target := BUDGET_MAX;
  live := BUDGET_MAX;
end;

-- Governor: choose the youngest pausable stream while the rest does not fit
ruleset s: stream_t do
rule "pause chosen"
  pending() & admitted_total() > target & pausable(s)
  & !(exists o: stream_t do o != s & older(s, o) & pausable(o) endexists)
==>
  gov[s].state := G_PAUSING;
  gov[s].answer_left := gov[s].done_left;
end;
endruleset;

rule "live budget takes the target"
  pending() & admitted_total() + pausing_total() <= target
==>
  live := target;
end;

ruleset s: stream_t do
rule "paused"
  gov[s].state = G_PAUSING & gov[s].answer_left = 0 & gov[s].done_left > 0
==>
  gov[s].state := G_PAUSED;
end;
endruleset;

-- Paused streams first, oldest first, and only once every decrease is over
ruleset s: stream_t do
rule "resume"
  !pending() & resumable(s) & admitted_total() + pausing_total() + weight(s) <= live
  & !(exists o: stream_t do older(o, s) & resumable(o) endexists)
==>
  gov[s].state := G_ADMITTED;
  sched[s].resume_wanted := true;
end;
endruleset;

ruleset s: stream_t do
rule "admit"
  !pending() & gov[s].state = G_QUEUED & !any_resumable() & tiles_free(s)
  & admitted_total() + pausing_total() + weight(s) <= live & !blocked_by_aged(s)
==>
  gov[s].state := G_ADMITTED;
  gov[s].done_left := set_size(s);
  for o: stream_t do
    if older(o, s) & gov[o].state = G_QUEUED & gov[o].passed < AGE_LIMIT then
      gov[o].passed := gov[o].passed + 1;
    endif;
  endfor;
end;
endruleset;

-- Release once every tile has sent done
ruleset s: stream_t do
rule "complete"
  gov[s].done_left = 0 & gov[s].end_injected
  & (gov[s].state = G_ADMITTED | gov[s].state = G_PAUSING | gov[s].state = G_PAUSED)
==>
  if gov[s].state = G_PAUSED then
    error "paused stream completed";
  endif;
  gov[s].state := G_DONE;
end;

rule "error released"
  gov[s].state = G_ERROR & gov[s].held & gov[s].done_left = 0
==>
  gov[s].held := false;
end;
endruleset;

-- Completion timeout: nothing left to inject, or pausing
ruleset s: stream_t do
rule "timeout"
  (gov[s].state = G_ADMITTED & gov[s].end_injected & gov[s].done_left > 0)
  | gov[s].state = G_PAUSING
==>
  gov[s].state := G_ERROR;
  gov[s].held := true;
  sched[s].abort_wanted := true;
end;
endruleset;

-- Responses reach the governor
ruleset n: node_t do
rule "response"
  nodes[n].resp_count > 0
==>
  alias r: nodes[n].resp[0] do
    alias g: gov[r.stream] do
      if r.kind = R_DONE then
        if g.done_left = 0
           | !(g.state = G_ADMITTED | g.state = G_PAUSING | (g.state = G_ERROR & g.held)) then
          error "done response not expected";
        endif;
        g.done_left := g.done_left - 1;
        if g.state = G_PAUSING then
          g.answer_left := g.answer_left - 1;
        endif;
      else
        if g.state = G_PAUSING & g.answer_left > 0 then
          g.answer_left := g.answer_left - 1;
        elsif !(g.state = G_ERROR & g.held) then
          error "paused response not expected";
        endif;
      endif;
    endalias;
  endalias;
  pop_resp(n);
end;
endruleset;

-- Scheduler: setup, data, end, pause, resume and abort markers
ruleset s: stream_t do
rule "setup marker"
  holds_tiles(s) & gov[s].state != G_PAUSED & !sched[s].setup_sent
==>
  multicast(M_SETUP, s);
  sched[s].setup_sent := true;
end;

rule "data packet"
  s = SCAN & gov[s].state = G_ADMITTED & sched[s].setup_sent & !sched[s].resume_wanted
  & sched[s].data_sent < DATA_PACKETS
==>
  multicast(M_DATA, s);
  sched[s].data_sent := sched[s].data_sent + 1;
end;

rule "end marker picked"
  gov[s].state = G_ADMITTED & sched[s].setup_sent & !sched[s].resume_wanted
  & (s = MBIST | sched[s].data_sent = DATA_PACKETS) & !sched[s].end_picked
==>
  sched[s].end_picked := true;
end;

rule "end marker injected"
  sched[s].end_picked & !gov[s].end_injected
==>
  multicast(M_END, s);
  gov[s].end_injected := true;
end;

rule "pause marker"
  gov[s].state = G_PAUSING & sched[s].setup_sent & !sched[s].pause_sent
  & (s = MBIST | !sched[s].end_picked) & (!sched[s].end_picked | gov[s].end_injected)
==>
  multicast(M_PAUSE, s);
  sched[s].pause_sent := true;
end;

rule "resume marker"
  sched[s].resume_wanted
==>
  multicast(M_RESUME, s);
  sched[s].resume_wanted := false;
  sched[s].pause_sent := false;
end;

rule "abort marker"
  sched[s].abort_wanted & sched[s].setup_sent & (!sched[s].end_picked | gov[s].end_injected)
==>
  multicast(M_ABORT, s);
  sched[s].abort_wanted := false;
  sched[s].abort_sent := true;
end;
endruleset;

-- Nodes take their messages in order
ruleset n: node_t do
rule "node message"
  nodes[n].count > 0
==>
  alias m: nodes[n].queue[0] do
    alias st: nodes[n].state[m.stream] do
      switch m.kind
        case M_SETUP:
          if st != N_IDLE then error "setup marker not expected"; endif;
          for o: stream_t do
            if o != m.stream & (nodes[n].state[o] = N_RUN | nodes[n].state[o] = N_PAUSED) then
              error "two streams on one node";
            endif;
          endfor;
          st := N_RUN;
        case M_DATA:
          if st != N_RUN then error "data packet not expected"; endif;
        case M_END:
          if st != N_RUN then error "end marker not expected"; endif;
          if m.stream = SCAN | nodes[n].harvested then
            respond(n, R_DONE, m.stream);
            st := N_DONE;
          else
            nodes[n].end_seen[m.stream] := true;
          endif;
        case M_PAUSE:
          if st = N_RUN then
            respond(n, R_PAUSED, m.stream);
            st := N_PAUSED;
          elsif st != N_DONE then
            error "pause marker not expected";
          endif;
        case M_RESUME:
          if st = N_PAUSED then
            st := N_RUN;
          elsif st != N_DONE then
            error "resume marker not expected";
          endif;
        case M_ABORT:
          if st = N_RUN | st = N_PAUSED then
            respond(n, R_DONE, m.stream);
            st := N_DONE;
          elsif st != N_DONE then
            error "abort marker not expected";
          endif;
      endswitch;
    endalias;
  endalias;
  pop(n);
end;

-- The MBIST engine finishes its program after the end marker
rule "MBIST finished"
  nodes[n].state[MBIST] = N_RUN & nodes[n].end_seen[MBIST] & !nodes[n].harvested
==>
  respond(n, R_DONE, MBIST);
  nodes[n].state[MBIST] := N_DONE;
end;
endruleset;

-- Both streams over and every queue empty: start again
rule "all finished"
  forall s: stream_t do
    gov[s].state = G_DONE | (gov[s].state = G_ERROR & !gov[s].held & !sched[s].abort_wanted)
  endforall
  & forall n: node_t do nodes[n].count = 0 & nodes[n].resp_count = 0 endforall
==>
  reset_all();
end;

-- Properties
invariant "budget: admitted plus pausing at or under the live budget"
  admitted_total() + pausing_total() <= live;

invariant "no stream released while a node of it still runs"
  forall s: stream_t do
    (gov[s].state = G_DONE | (gov[s].state = G_ERROR & !gov[s].held))
    -> forall n: node_t do
         in_set(s, n) -> (nodes[n].state[s] = N_DONE | nodes[n].state[s] = N_IDLE)
       endforall
  endforall;

invariant "no charged weight without a running node or a marker in flight"
  forall s: stream_t do
    gov[s].state = G_PAUSED
    -> forall n: node_t do
         in_set(s, n) -> nodes[n].state[s] != N_RUN
       endforall
  endforall;

liveness "every paused stream is resumed or aborted"
  forall s: stream_t do gov[s].state != G_PAUSED endforall;

liveness "every stream finishes"
  forall s: stream_t do gov[s].state = G_DONE | gov[s].state = G_ERROR endforall;

-- Cases the model must reach; a cover that is never hit fails the run
cover "the scan stream pauses"
  gov[SCAN].state = G_PAUSED;

cover "the MBIST stream pauses"
  gov[MBIST].state = G_PAUSED;

cover "a timeout while pausing"
  exists s: stream_t do gov[s].state = G_ERROR & gov[s].answer_left > 0 endexists;

cover "a pause chosen with the end marker on its way"
  gov[SCAN].state = G_PAUSING & sched[SCAN].end_picked & !gov[SCAN].end_injected;

cover "an aged stream flagged"
  exists s: stream_t do flagged(s) endexists;

cover "a pause marker reaches a finished node"
  exists n: node_t do
    nodes[n].count > 0 & nodes[n].queue[0].kind = M_PAUSE
    & nodes[n].state[nodes[n].queue[0].stream] = N_DONE
  endexists;

cover "a harvested node answers a pause marker"
  nodes[0].harvested & nodes[0].state[SCAN] = N_PAUSED;
