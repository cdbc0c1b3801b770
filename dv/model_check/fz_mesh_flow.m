-- Fitzroy-PSN mesh flow control, 2 x 2 routers

const
  MESH: 2;
  NUM_ROUTERS: 4;
  NUM_PORTS: 5;
  NUM_VCS: 4;
  MAX_DEPTH: 3;
  MAX_LEN: 2;
  NUM_PKTS: 3;
  NUM_SCENARIOS: 3;
  NUM_SOURCES: 5;

  PORT_N: 0;
  PORT_E: 1;
  PORT_S: 2;
  PORT_W: 3;
  PORT_L: 4;

  VC_UA: 0;
  VC_UE: 1;
  VC_MC: 2;
  VC_RS: 3;

  -- destination and source index of the controller
  CTRL: 4;

  -- traffic classes of the packet table
  CLASS_UC: 0;
  CLASS_MC: 1;
  CLASS_RS: 2;

type
  router_t: 0..NUM_ROUTERS-1;
  port_t: 0..NUM_PORTS-1;
  vc_t: 0..NUM_VCS-1;
  pkt_t: 0..NUM_PKTS-1;
  seq_t: 0..MAX_LEN-1;
  len_t: 0..MAX_LEN;
  count_t: 0..MAX_DEPTH;
  slot_t: 0..MAX_DEPTH-1;
  dest_t: 0..NUM_ROUTERS;
  source_t: 0..NUM_SOURCES-1;
  class_t: 0..2;
  scenario_t: 0..NUM_SCENARIOS-1;

  flit_t: record
    pkt: pkt_t;
    seq: seq_t;
  end;

  input_vc_t: record
    cnt: count_t;
    slot: array[slot_t] of flit_t;
    receiving: boolean;
    receiving_pkt: pkt_t;
    -- wormhole route of the front packet
    active: boolean;
    out_port: port_t;
    out_vc: vc_t;
    -- multicast replication of the front packet
    routed: boolean;
    branch: array[port_t] of boolean;
    granted: array[port_t] of boolean;
    sent: array[port_t] of len_t;
    freed: len_t;
  end;

  output_vc_t: record
    cred: count_t;
    returning: count_t;
    owned: boolean;
  end;

  source_vc_t: record
    cred: count_t;
    returning: count_t;
    next: 0..NUM_PKTS;
    seq: len_t;
  end;

var
  scenario: scenario_t;
  inputs: array[router_t] of array[port_t] of array[vc_t] of input_vc_t;
  outputs: array[router_t] of array[port_t] of array[vc_t] of output_vc_t;
  sources: array[source_t] of array[vc_t] of source_vc_t;
  delivered: array[pkt_t] of array[dest_t] of len_t;
  escaped: array[pkt_t] of boolean;
  returned: boolean;

-- Packet table
-- The untimed model shares nothing between VCs (the physical link and the
-- allocator are taken as fair), so each run checks one traffic class:
--   0: three unicast packets from the controller to router 3 (2, 2 and 1
--      flits), so that the adaptive VCs run out and the last head may have
--      to take the escape VC
--   1: two multicast packets of 2 flits from the controller, over the whole
--      mesh and over the East column, sharing the tree root
--   2: three responses from the hubs of routers 3, 1 and 2
-- Each scenario is a start state of its own, so one run checks all three.

function pkt_class(p: pkt_t): class_t;
begin
  switch scenario
    case 0: return CLASS_UC;
    case 1: return CLASS_MC;
    else return CLASS_RS;
  endswitch;
end;

function pkt_used(p: pkt_t): boolean;
begin
  return !(scenario = 1 & p = 2);
end;

function pkt_len(p: pkt_t): len_t;
begin
  if (scenario = 0 & p = 2) | (scenario = 2 & p = 1) then return 1; endif;
  return 2;
end;

function pkt_source(p: pkt_t): source_t;
begin
  if pkt_class(p) != CLASS_RS then return CTRL; endif;
  switch p
    case 0: return 3;
    case 1: return 1;
    else return 2;
  endswitch;
end;

function pkt_dest(p: pkt_t): router_t;
begin
  return 3;
end;

function rect_x0(p: pkt_t): 0..MESH-1;
begin
  if p = 1 then return 1; endif;
  return 0;
end;

function rect_y0(p: pkt_t): 0..MESH-1;
begin
  return 0;
end;

function rect_x1(p: pkt_t): 0..MESH-1;
begin
  return 1;
end;

function rect_y1(p: pkt_t): 0..MESH-1;
begin
  return 1;
end;

function pos_x(r: router_t): 0..MESH-1;
begin
  return r % MESH;
end;

function pos_y(r: router_t): 0..MESH-1;
begin
  return r / MESH;
end;

function class_vc_ok(p: pkt_t; v: vc_t): boolean;
begin
  switch pkt_class(p)
    case CLASS_UC: return v = VC_UA | v = VC_UE;
    case CLASS_MC: return v = VC_MC;
    else return v = VC_RS;
  endswitch;
end;

function wants(p: pkt_t; d: dest_t): boolean;
begin
  if !pkt_used(p) then return false; endif;
  switch pkt_class(p)
    case CLASS_UC: return d = pkt_dest(p);
    case CLASS_RS: return d = CTRL;
    else
      if d = CTRL then return false; endif;
      return rect_x0(p) <= pos_x(d) & pos_x(d) <= rect_x1(p)
           & rect_y0(p) <= pos_y(d) & pos_y(d) <= rect_y1(p);
  endswitch;
end;

function depth(v: vc_t): count_t;
begin
  if v = VC_MC then return 3; endif;
  return 2;
end;

-- Order of injection: each source sends its packets of one VC in table order
function source_vc(p: pkt_t): vc_t;
begin
  switch pkt_class(p)
    case CLASS_UC: return VC_UA;
    case CLASS_MC: return VC_MC;
    else return VC_RS;
  endswitch;
end;

function next_pkt(s: source_t; v: vc_t; from: 0..NUM_PKTS): 0..NUM_PKTS;
begin
  for p: pkt_t do
    if p >= from & pkt_used(p) & pkt_source(p) = s & source_vc(p) = v then
      return p;
    endif;
  endfor;
  return NUM_PKTS;
end;

-- Mesh wiring
function has_neighbour(r: router_t; o: port_t): boolean;
begin
  switch o
    case PORT_N: return pos_y(r) < MESH - 1;
    case PORT_E: return pos_x(r) < MESH - 1;
    case PORT_S: return pos_y(r) > 0;
    case PORT_W: return pos_x(r) > 0;
    else return false;
  endswitch;
end;

function neighbour(r: router_t; o: port_t): router_t;
begin
  switch o
    case PORT_N: return r + MESH;
    case PORT_E: return r + 1;
    case PORT_S: return r - MESH;
    else return r - 1;
  endswitch;
end;

function opposite(o: port_t): port_t;
begin
  switch o
    case PORT_N: return PORT_S;
    case PORT_E: return PORT_W;
    case PORT_S: return PORT_N;
    else return PORT_E;
  endswitch;
end;

-- Routes
function xy_port(r: router_t; p: pkt_t): port_t;
var dx: 0..MESH-1; dy: 0..MESH-1;
begin
  if pkt_class(p) = CLASS_RS then
    dx := 0;
    dy := 0;
  else
    dx := pos_x(pkt_dest(p));
    dy := pos_y(pkt_dest(p));
  endif;
  if dx > pos_x(r) then return PORT_E; endif;
  if dx < pos_x(r) then return PORT_W; endif;
  if dy > pos_y(r) then return PORT_N; endif;
  if dy < pos_y(r) then return PORT_S; endif;
  if pkt_class(p) = CLASS_RS then return PORT_W; endif;
  return PORT_L;
end;

function productive(r: router_t; p: pkt_t; o: port_t): boolean;
begin
  switch o
    case PORT_E: return pos_x(pkt_dest(p)) > pos_x(r);
    case PORT_W: return pos_x(pkt_dest(p)) < pos_x(r);
    case PORT_N: return pos_y(pkt_dest(p)) > pos_y(r);
    case PORT_S: return pos_y(pkt_dest(p)) < pos_y(r);
    else return false;
  endswitch;
end;

-- XY tree: a packet travelling along X branches into every column of the
-- rectangle it passes, and a packet travelling along Y only goes on.
function mc_branch(r: router_t; p: pkt_t; i: port_t; o: port_t): boolean;
var x: 0..MESH-1; y: 0..MESH-1; in_x: boolean; in_y: boolean; along_x: boolean;
begin
  x := pos_x(r);
  y := pos_y(r);
  in_x := rect_x0(p) <= x & x <= rect_x1(p);
  in_y := rect_y0(p) <= y & y <= rect_y1(p);
  along_x := i = PORT_W | i = PORT_E | i = PORT_L;
  switch o
    case PORT_E: return along_x & i != PORT_E & x < rect_x1(p);
    case PORT_W: return along_x & i != PORT_W & x > rect_x0(p);
    case PORT_N: return in_x & (along_x | i = PORT_S) & y < rect_y1(p);
    case PORT_S: return in_x & (along_x | i = PORT_N) & y > rect_y0(p);
    else return in_x & in_y;
  endswitch;
end;

-- Delivery at a hub or at the controller
procedure deliver(d: dest_t; v: vc_t; f: flit_t);
begin
  if !wants(f.pkt, d) then
    error "flit delivered where its packet is not addressed";
  endif;
  if !class_vc_ok(f.pkt, v) then
    error "flit delivered on a VC of another class";
  endif;
  if delivered[f.pkt][d] != f.seq then
    error "flit lost, duplicated or out of order";
  endif;
  delivered[f.pkt][d] := delivered[f.pkt][d] + 1;
end;

-- Receipt into a VC buffer; anything the buffer does not expect is an error
procedure receive(r: router_t; i: port_t; v: vc_t; f: flit_t);
begin
  alias b: inputs[r][i][v] do
    if b.cnt >= depth(v) then
      error "flit sent without a credit";
    endif;
    if !class_vc_ok(f.pkt, v) then
      error "flit on a VC of another class";
    endif;
    if b.receiving then
      if f.pkt != b.receiving_pkt then
        error "packets interleaved on one VC";
      endif;
    elsif f.seq != 0 then
      error "body flit without a head";
    endif;
    if i != PORT_L & v = VC_UE then
      escaped[f.pkt] := true;
    endif;
    if i != PORT_L & v = VC_UA & escaped[f.pkt] then
      returned := true;
    endif;
    b.slot[b.cnt] := f;
    b.cnt := b.cnt + 1;
    if f.seq + 1 = pkt_len(f.pkt) then
      b.receiving := false;
      undefine b.receiving_pkt;
    else
      b.receiving := true;
      b.receiving_pkt := f.pkt;
    endif;
  endalias;
end;

procedure send(r: router_t; o: port_t; v: vc_t; f: flit_t);
begin
  alias ov: outputs[r][o][v] do
    if ov.cred = 0 then
      error "flit sent without a credit";
    endif;
    ov.cred := ov.cred - 1;
    if o = PORT_L then
      deliver(r, v, f);
      ov.returning := ov.returning + 1;
    elsif r = 0 & o = PORT_W then
      deliver(CTRL, v, f);
      ov.returning := ov.returning + 1;
    elsif has_neighbour(r, o) then
      receive(neighbour(r, o), opposite(o), v, f);
    else
      error "flit sent off the mesh";
    endif;
  endalias;
end;

-- Credit back to whoever feeds this buffer
-- A credit on a mesh link reaches its counter at once in the unicast and
-- multicast scenarios, and so does one on the controller's link in the
-- multicast scenario, to keep the run short. Hub credits always come late.
procedure return_credit(r: router_t; i: port_t; v: vc_t);
begin
  if i = PORT_L then
    sources[r][v].returning := sources[r][v].returning + 1;
  elsif r = 0 & i = PORT_W then
    if scenario = 1 then
      sources[CTRL][v].cred := sources[CTRL][v].cred + 1;
    else
      sources[CTRL][v].returning := sources[CTRL][v].returning + 1;
    endif;
  else
    alias ov: outputs[neighbour(r, i)][opposite(i)][v] do
      if scenario != 2 then
        ov.cred := ov.cred + 1;
      else
        ov.returning := ov.returning + 1;
      endif;
    endalias;
  endif;
end;

procedure pop(r: router_t; i: port_t; v: vc_t);
begin
  alias b: inputs[r][i][v] do
    for k: slot_t do
      if k + 1 < b.cnt then
        b.slot[k] := b.slot[k + 1];
      endif;
    endfor;
    b.cnt := b.cnt - 1;
    undefine b.slot[b.cnt];
  endalias;
  return_credit(r, i, v);
end;

procedure clear_route(var b: input_vc_t);
begin
  b.active := false;
  undefine b.out_port;
  undefine b.out_vc;
  b.routed := false;
  for o: port_t do
    b.branch[o] := false;
    b.granted[o] := false;
    b.sent[o] := 0;
  endfor;
  b.freed := 0;
end;

function all_done(): boolean;
begin
  for p: pkt_t do
    for d: dest_t do
      if wants(p, d) & delivered[p][d] != pkt_len(p) then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

function output_free(r: router_t; o: port_t; v: vc_t): boolean;
begin
  return !outputs[r][o][v].owned & outputs[r][o][v].cred > 0;
end;

-- A unicast head may take an adaptive VC in any productive direction that
-- is free and has a credit; only when none has, it takes the escape VC in
-- its XY direction. The choice is made again every time the head bids.
function any_adaptive(r: router_t; p: pkt_t): boolean;
begin
  for d: port_t do
    if productive(r, p, d) & output_free(r, d, VC_UA) then
      return true;
    endif;
  endfor;
  return false;
end;

function head_vc(r: router_t; p: pkt_t; v: vc_t; o: port_t): vc_t;
begin
  if v = VC_RS | xy_port(r, p) = PORT_L then
    return v;
  endif;
  if productive(r, p, o) & output_free(r, o, VC_UA) then
    return VC_UA;
  endif;
  return VC_UE;
end;

function head_choice_ok(r: router_t; p: pkt_t; v: vc_t; o: port_t): boolean;
begin
  if v = VC_RS | xy_port(r, p) = PORT_L then
    return o = xy_port(r, p) & output_free(r, o, v);
  endif;
  if productive(r, p, o) & output_free(r, o, VC_UA) then
    return true;
  endif;
  return o = xy_port(r, p) & !any_adaptive(r, p) & output_free(r, o, VC_UE);
end;

ruleset sc: scenario_t do
startstate
begin
  scenario := sc;
  for r: router_t do
    for i: port_t do
      for v: vc_t do
        alias b: inputs[r][i][v] do
          b.cnt := 0;
          undefine b.slot;
          b.receiving := false;
          undefine b.receiving_pkt;
          clear_route(b);
        endalias;
        alias ov: outputs[r][i][v] do
          ov.cred := depth(v);
          ov.returning := 0;
          ov.owned := false;
        endalias;
      endfor;
    endfor;
  endfor;
  for s: source_t do
    for v: vc_t do
      sources[s][v].cred := depth(v);
      sources[s][v].returning := 0;
      sources[s][v].next := next_pkt(s, v, 0);
      sources[s][v].seq := 0;
    endfor;
  endfor;
  for p: pkt_t do
    for d: dest_t do
      delivered[p][d] := 0;
    endfor;
    escaped[p] := false;
  endfor;
  returned := false;
end;
endruleset;

-- Injection by the controller (router 0 West) and the hubs (Local)
ruleset s: source_t; v: vc_t do
  rule "inject"
    sources[s][v].next < NUM_PKTS
    & sources[s][v].cred > 0
    & (sources[s][v].seq > 0 | v != VC_MC
       | sources[s][v].cred >= pkt_len(sources[s][v].next))
  ==>
  var f: flit_t;
  begin
    alias sv: sources[s][v] do
      f.pkt := sv.next;
      f.seq := sv.seq;
      sv.cred := sv.cred - 1;
      if s = CTRL then
        receive(0, PORT_W, v, f);
      else
        receive(s, PORT_L, v, f);
      endif;
      if sv.seq + 1 = pkt_len(sv.next) then
        sv.seq := 0;
        sv.next := next_pkt(s, v, sv.next + 1);
      else
        sv.seq := sv.seq + 1;
      endif;
    endalias;
  end;

  rule "source credit returns"
    sources[s][v].returning > 0
  ==>
  begin
    alias sv: sources[s][v] do
      if sv.cred >= depth(v) then
        error "credit above depth";
      endif;
      sv.cred := sv.cred + 1;
      sv.returning := sv.returning - 1;
    endalias;
  end;
endruleset;

ruleset r: router_t; o: port_t; v: vc_t do
  rule "output credit returns"
    outputs[r][o][v].returning > 0
  ==>
  begin
    alias ov: outputs[r][o][v] do
      if ov.cred >= depth(v) then
        error "credit above depth";
      endif;
      ov.cred := ov.cred + 1;
      ov.returning := ov.returning - 1;
    endalias;
  end;
endruleset;

-- Wormhole VCs: allocate an output VC to the head, then move flits
ruleset r: router_t; i: port_t; v: vc_t; o: port_t do
  rule "wormhole head allocation"
    v != VC_MC
    & inputs[r][i][v].cnt > 0
    & !inputs[r][i][v].active
    & head_choice_ok(r, inputs[r][i][v].slot[0].pkt, v, o)
  ==>
  var ov: vc_t;
  begin
    alias b: inputs[r][i][v] do
      if b.slot[0].seq != 0 then
        error "body flit at the front of an idle VC";
      endif;
      ov := head_vc(r, b.slot[0].pkt, v, o);
      b.active := true;
      b.out_port := o;
      b.out_vc := ov;
      outputs[r][o][ov].owned := true;
    endalias;
  end;
endruleset;

ruleset r: router_t; i: port_t; v: vc_t do
  rule "wormhole flit moves"
    v != VC_MC
    & inputs[r][i][v].cnt > 0
    & inputs[r][i][v].active
    & outputs[r][inputs[r][i][v].out_port][inputs[r][i][v].out_vc].cred > 0
  ==>
  var f: flit_t; o: port_t; ov: vc_t;
  begin
    alias b: inputs[r][i][v] do
      f := b.slot[0];
      o := b.out_port;
      ov := b.out_vc;
      pop(r, i, v);
      send(r, o, ov, f);
      if f.seq + 1 = pkt_len(f.pkt) then
        outputs[r][o][ov].owned := false;
        clear_route(b);
      endif;
    endalias;
  end;

  -- Multicast: the tree is fixed by the head, each branch reserves room
  -- for the whole packet and then runs on its own.
  rule "multicast route"
    v = VC_MC
    & inputs[r][i][v].cnt > 0
    & !inputs[r][i][v].routed
  ==>
  begin
    alias b: inputs[r][i][v] do
      if b.slot[0].seq != 0 then
        error "body flit at the front of an idle VC";
      endif;
      b.routed := true;
      for o: port_t do
        b.branch[o] := mc_branch(r, b.slot[0].pkt, i, o);
        if b.branch[o] & o != PORT_L & !(r = 0 & o = PORT_W)
           & !has_neighbour(r, o) then
          error "multicast branch off the mesh";
        endif;
      endfor;
    endalias;
  end;

  rule "multicast slot freed"
    v = VC_MC
    & inputs[r][i][v].cnt > 0
    & inputs[r][i][v].routed
    & forall o: port_t do
        inputs[r][i][v].branch[o]
        -> inputs[r][i][v].sent[o] > inputs[r][i][v].freed
      endforall
  ==>
  var p: pkt_t;
  begin
    alias b: inputs[r][i][v] do
      p := b.slot[0].pkt;
      if b.slot[0].seq != b.freed then
        error "multicast slot freed out of order";
      endif;
      pop(r, i, v);
      b.freed := b.freed + 1;
      if b.freed = pkt_len(p) then
        clear_route(b);
      endif;
    endalias;
  end;
endruleset;

ruleset r: router_t; i: port_t; o: port_t do
  rule "multicast branch allocation"
    inputs[r][i][VC_MC].routed
    & inputs[r][i][VC_MC].branch[o]
    & !inputs[r][i][VC_MC].granted[o]
    & inputs[r][i][VC_MC].sent[o] = 0
    & !outputs[r][o][VC_MC].owned
    & outputs[r][o][VC_MC].cred >= pkt_len(inputs[r][i][VC_MC].slot[0].pkt)
  ==>
  begin
    inputs[r][i][VC_MC].granted[o] := true;
    outputs[r][o][VC_MC].owned := true;
  end;

  rule "multicast branch flit moves"
    inputs[r][i][VC_MC].granted[o]
    & inputs[r][i][VC_MC].sent[o] - inputs[r][i][VC_MC].freed
      < inputs[r][i][VC_MC].cnt
    & outputs[r][o][VC_MC].cred > 0
  ==>
  var f: flit_t;
  begin
    alias b: inputs[r][i][VC_MC] do
      f := b.slot[b.sent[o] - b.freed];
      if f.pkt != b.slot[0].pkt | f.seq != b.sent[o] then
        error "multicast branch read the wrong flit";
      endif;
      send(r, o, VC_MC, f);
      b.sent[o] := b.sent[o] + 1;
      if b.sent[o] = pkt_len(f.pkt) then
        b.granted[o] := false;
        outputs[r][o][VC_MC].owned := false;
      endif;
    endalias;
  end;
endruleset;

-- Start again once every packet has arrived, every buffer is empty and every
-- credit is back, so that only a real stall is left without a successor
-- state. A multicast slot may still hold a flit that all its branches have
-- delivered, so the rule waits for empty buffers rather than flagging them.
rule "all delivered"
  all_done()
  & forall s: source_t do forall v: vc_t do
      sources[s][v].next = NUM_PKTS & sources[s][v].returning = 0
    endforall endforall
  & forall r: router_t do forall o: port_t do forall v: vc_t do
      outputs[r][o][v].returning = 0 & inputs[r][o][v].cnt = 0
    endforall endforall endforall
==>
begin
  for p: pkt_t do
    for d: dest_t do
      delivered[p][d] := 0;
    endfor;
    escaped[p] := false;
  endfor;
  returned := false;
  for s: source_t do
    for v: vc_t do
      sources[s][v].next := next_pkt(s, v, 0);
    endfor;
  endfor;
end;

invariant "credits within depth"
  forall r: router_t do forall o: port_t do forall v: vc_t do
    outputs[r][o][v].cred + outputs[r][o][v].returning <= depth(v)
  endforall endforall endforall;

invariant "buffers within depth"
  forall r: router_t do forall i: port_t do forall v: vc_t do
    inputs[r][i][v].cnt <= depth(v)
  endforall endforall endforall;

-- Credits held, in flight back and flits buffered add up to the depth
invariant "credit conservation on mesh links"
  forall r: router_t do forall o: port_t do forall v: vc_t do
    (o != PORT_L & has_neighbour(r, o))
    -> outputs[r][o][v].cred + outputs[r][o][v].returning
       + inputs[neighbour(r, o)][opposite(o)][v].cnt = depth(v)
  endforall endforall endforall;

-- Cases the scenarios must reach; a cover that is never hit fails the run
cover "a unicast head takes the escape VC"
  exists p: pkt_t do escaped[p] endexists;

cover "an escape packet returns to the adaptive VC at the next router"
  returned;

cover "a multicast head waits for room for the whole packet"
  exists r: router_t do exists i: port_t do exists o: port_t do
    inputs[r][i][VC_MC].routed & inputs[r][i][VC_MC].branch[o]
    & !inputs[r][i][VC_MC].granted[o] & inputs[r][i][VC_MC].sent[o] = 0
    & !outputs[r][o][VC_MC].owned & outputs[r][o][VC_MC].cred > 0
    & outputs[r][o][VC_MC].cred < pkt_len(inputs[r][i][VC_MC].slot[0].pkt)
  endexists endexists endexists;

cover "two multicast branches of one packet at different flits"
  exists r: router_t do exists i: port_t do exists o: port_t do exists q: port_t do
    inputs[r][i][VC_MC].branch[o] & inputs[r][i][VC_MC].branch[q]
    & inputs[r][i][VC_MC].sent[o] > inputs[r][i][VC_MC].sent[q]
  endexists endexists endexists endexists;

cover "two response heads bid for one output"
  exists r: router_t do exists i: port_t do exists j: port_t do
    i < j
    & inputs[r][i][VC_RS].cnt > 0 & !inputs[r][i][VC_RS].active
    & inputs[r][j][VC_RS].cnt > 0 & !inputs[r][j][VC_RS].active
    & xy_port(r, inputs[r][i][VC_RS].slot[0].pkt) = xy_port(r, inputs[r][j][VC_RS].slot[0].pkt)
  endexists endexists endexists;
