const
  NODES: 3;
  CAP: 3;                 -- copies queued or in flight on one link
  PORT_A: 0;
  PORT_B: 1;
  RING_SOURCE: 2;         -- injects with its own sequence number, nodes 0 and 1 are RedBoxes
  HOLD_BEHIND_CUT: true;  -- false gives the rule as first written

type
  node_t: 0..NODES-1;
  port_t: 0..1;
  slot_t: 0..CAP-1;
  count_t: 0..CAP;
  end_e: enum { OPEN, GOOD, BAD };
  origin_e: enum { FROM_PRP, FROM_RING };

  copy_t: record
    origin: node_t;   -- node that injected this copy into the ring
    cut: boolean;     -- sent cut-through
    state: end_e;
    seen: boolean;    -- receiver has taken its header decision
    rx_cut: boolean;  -- receiver cut it through to its other port
    rx_sf: boolean;   -- receiver forwards it store-and-forward at the end
  end;

  link_t: record
    up: boolean;
    used: count_t;
    slot: array [slot_t] of copy_t;
  end;

var
  origin: origin_e;
  link: array [node_t] of array [port_t] of link_t;  -- egress link of a node port
  fwd: array [node_t] of array [port_t] of boolean;
  deliv: array [node_t] of boolean;
  alive: array [node_t] of boolean;
  pending: array [node_t] of boolean;  -- interlink frame not yet injected
  held: array [node_t] of array [port_t] of boolean;
  held_origin: array [node_t] of array [port_t] of node_t;
  failed: boolean;
  settled: boolean;
  sent_good: array [node_t] of array [port_t] of 0..1;
  delivered: array [node_t] of 0..1;

-- TOPOLOGY
-- Egress A of node n reaches port B of node n+1, egress B reaches port A of
-- node n-1, so a copy keeps its port letter around the ring.

function next_node(n: node_t; p: port_t): node_t;
begin
  if p = PORT_A then
    return (n + 1) % NODES;
  else
    return (n + NODES - 1) % NODES;
  end;
end;

function is_destination(m: node_t): boolean;
begin
  if origin = FROM_PRP then
    return m = RING_SOURCE;
  else
    return m != RING_SOURCE;
  end;
end;

function cut_open(n: node_t; p: port_t): boolean;
begin
  for i: slot_t do
    if i < link[n][p].used then
      if link[n][p].slot[i].cut & link[n][p].slot[i].state = OPEN then
        return true;
      end;
    end;
  end;
  return false;
end;

function any_open(n: node_t; p: port_t): boolean;
begin
  for i: slot_t do
    if i < link[n][p].used then
      if link[n][p].slot[i].state = OPEN then
        return true;
      end;
    end;
  end;
  return false;
end;

-- LINK QUEUES

procedure send(n: node_t; p: port_t; from: node_t; cut: boolean);
var k: count_t;
begin
  if from = n then
    error "node forwards its own frame";
  end;
  k := link[n][p].used;
  if k = CAP then
    error "link queue overflow";
  end;
  link[n][p].slot[k].origin := from;
  link[n][p].slot[k].cut := cut;
  link[n][p].slot[k].state := OPEN;
  link[n][p].slot[k].seen := false;
  link[n][p].slot[k].rx_cut := false;
  link[n][p].slot[k].rx_sf := false;
  link[n][p].used := k + 1;
end;

procedure inject(n: node_t; p: port_t);
var k: count_t;
begin
  k := link[n][p].used;
  if k = CAP then
    error "link queue overflow";
  end;
  link[n][p].slot[k].origin := n;
  link[n][p].slot[k].cut := false;
  link[n][p].slot[k].state := OPEN;
  link[n][p].slot[k].seen := false;
  link[n][p].slot[k].rx_cut := false;
  link[n][p].slot[k].rx_sf := false;
  link[n][p].used := k + 1;
end;

procedure pop(n: node_t; p: port_t);
begin
  for i: slot_t do
    if i + 1 < link[n][p].used then
      link[n][p].slot[i] := link[n][p].slot[i + 1];
    end;
  end;
  link[n][p].used := link[n][p].used - 1;
  undefine link[n][p].slot[link[n][p].used];
end;

procedure count_good(n: node_t; p: port_t);
begin
  if sent_good[n][p] = 1 then
    error "frame leaves a ring port twice";
  end;
  sent_good[n][p] := 1;
end;

-- Close the cut-through copy on egress p of node n when its source frame ends.
procedure close_cut(n: node_t; p: port_t; good: boolean);
var found: boolean;
begin
  found := false;
  for i: slot_t do
    if i < link[n][p].used & !found then
      if link[n][p].slot[i].cut & link[n][p].slot[i].state = OPEN then
        found := true;
        if good then
          link[n][p].slot[i].state := GOOD;
          count_good(n, p);
        else
          link[n][p].slot[i].state := BAD;
        end;
      end;
    end;
  end;
end;

-- Cut a link. The frame on the wire ends bad at the receiver, queued copies are lost.
procedure cut_link(n: node_t; p: port_t);
begin
  link[n][p].up := false;
  if link[n][p].used > 0 then
    if link[n][p].slot[0].seen then
      link[n][p].slot[0].state := BAD;
      while link[n][p].used > 1 do
        link[n][p].used := link[n][p].used - 1;
        undefine link[n][p].slot[link[n][p].used];
      end;
    else
      while link[n][p].used > 0 do
        link[n][p].used := link[n][p].used - 1;
        undefine link[n][p].slot[link[n][p].used];
      end;
    end;
  end;
end;

-- DUPLICATE BITS
-- A forwarded copy test-and-sets its bit. With the hold, a copy that loses to
-- a cut-through copy still in transmission on that port waits for its end.

procedure forward_sf(m: node_t; q: port_t; from: node_t);
begin
  if link[m][q].up then
    if !fwd[m][q] then
      fwd[m][q] := true;
      send(m, q, from, false);
    elsif HOLD_BEHIND_CUT & cut_open(m, q) then
      if held[m][q] then
        error "second copy held behind one cut-through copy";
      end;
      held[m][q] := true;
      held_origin[m][q] := from;
    end;
  end;
end;

procedure deliver(m: node_t);
begin
  if !deliv[m] & origin = FROM_RING & m = RING_SOURCE then
    error "own frame delivered back to the interlink";
  end;
  if !deliv[m] then
    deliv[m] := true;
    if delivered[m] = 1 then
      error "frame delivered twice to one interlink";
    end;
    delivered[m] := 1;
  end;
end;

-- Frame end at node m for the copy at the head of its ingress link.
procedure frame_end(n: node_t; p: port_t);
var m: node_t;
var good: boolean;
begin
  m := next_node(n, p);
  good := link[n][p].slot[0].state = GOOD & alive[m];
  if link[n][p].slot[0].rx_cut & alive[m] then
    close_cut(m, p, good);
    if !good then
      fwd[m][p] := false;
      if held[m][p] then
        held[m][p] := false;
        if link[m][p].up then
          fwd[m][p] := true;
          if held_origin[m][p] = m then
            inject(m, p);
          else
            send(m, p, held_origin[m][p], false);
          end;
        end;
        undefine held_origin[m][p];
      end;
    elsif held[m][p] then
      held[m][p] := false;
      undefine held_origin[m][p];
    end;
  end;
  if good then
    if link[n][p].slot[0].rx_sf then
      forward_sf(m, p, link[n][p].slot[0].origin);
    end;
    if is_destination(m) | origin = FROM_RING then
      deliver(m);
    end;
  end;
  pop(n, p);
end;

procedure kill(n: node_t);
var m: node_t;
begin
  alive[n] := false;
  pending[n] := false;
  for p: port_t do
    cut_link(n, p);
    m := next_node(n, p);
    cut_link(m, 1 - p);
    held[n][p] := false;
    undefine held_origin[n][p];
  end;
end;

-- RULES

ruleset n: node_t do
  rule "inject from interlink"
    alive[n] & pending[n]
  ==>
  begin
    pending[n] := false;
    if origin = FROM_RING then
      -- own sequence number: all three bits set, both ports sent
      deliv[n] := true;
      for p: port_t do
        fwd[n][p] := true;
        if link[n][p].up then
          inject(n, p);
        end;
      end;
    else
      -- RCT sequence number kept: only ports whose bit was clear
      for p: port_t do
        if link[n][p].up then
          if !fwd[n][p] then
            fwd[n][p] := true;
            inject(n, p);
          elsif HOLD_BEHIND_CUT & cut_open(n, p) then
            if held[n][p] then
              error "second copy held behind one cut-through copy";
            end;
            held[n][p] := true;
            held_origin[n][p] := n;
          end;
        end;
      end;
    end;
  end;

  rule "PRP LAN loses its copy"
    !failed & origin = FROM_PRP & pending[n]
  ==>
  begin
    failed := true;
    pending[n] := false;
  end;

  rule "RedBox dies"
    !failed & alive[n] & n != RING_SOURCE
  ==>
  begin
    failed := true;
    kill(n);
  end;

  ruleset p: port_t do
    rule "link cut"
      !failed & p = PORT_A
    ==>
    begin
      failed := true;
      cut_link(n, PORT_A);
      cut_link(next_node(n, PORT_A), PORT_B);
    end;

    -- the first open store-and-forward copy finishes transmission
    rule "copy sent"
      exists i: slot_t do
        i < link[n][p].used & link[n][p].slot[i].state = OPEN
        & !link[n][p].slot[i].cut
        & forall j: slot_t do j >= i | link[n][p].slot[j].state != OPEN end
      end
    ==>
    var done: boolean;
    begin
      done := false;
      for i: slot_t do
        if i < link[n][p].used & !done then
          if link[n][p].slot[i].state = OPEN then
            done := true;
            link[n][p].slot[i].state := GOOD;
            count_good(n, p);
          end;
        end;
      end;
    end;

    ruleset cut: boolean do
      rule "header decision"
        link[n][p].used > 0 & !link[n][p].slot[0].seen
        & (!cut | !any_open(next_node(n, p), p))
      ==>
      var m: node_t;
      begin
        m := next_node(n, p);
        link[n][p].slot[0].seen := true;
        if !alive[m] then
          error "copy reaches a dead node";
        end;
        -- no own-SA drop: only the bits keep a returning copy out
        if cut then
          if link[m][p].up & !fwd[m][p] then
            fwd[m][p] := true;
            send(m, p, link[n][p].slot[0].origin, true);
            link[n][p].slot[0].rx_cut := true;
          end;
        else
          link[n][p].slot[0].rx_sf := true;
        end;
      end;
    end;

    rule "frame end"
      link[n][p].used > 0 & link[n][p].slot[0].seen
      & link[n][p].slot[0].state != OPEN
    ==>
    begin
      frame_end(n, p);
    end;
  end;
end;

-- Flips a marker once everything has settled, so that the settled state is
-- not taken for a deadlock.
rule "quiescent"
  forall n: node_t do
    !pending[n]
    & forall p: port_t do link[n][p].used = 0 & !held[n][p] end
  end
==>
begin
  settled := !settled;
end;

ruleset o: origin_e do
  startstate
  begin
    origin := o;
    failed := false;
    settled := false;
    for n: node_t do
      alive[n] := true;
      deliv[n] := false;
      delivered[n] := 0;
      if o = FROM_PRP then
        pending[n] := n != RING_SOURCE;
      else
        pending[n] := n = RING_SOURCE;
      end;
      for p: port_t do
        link[n][p].up := true;
        link[n][p].used := 0;
        undefine link[n][p].slot;
        fwd[n][p] := false;
        held[n][p] := false;
        undefine held_origin[n][p];
        sent_good[n][p] := 0;
      end;
    end;
  end;
end;

-- PROPERTIES

invariant "every live destination gets the frame once"
  (forall n: node_t do
     !pending[n]
     & forall p: port_t do link[n][p].used = 0 & !held[n][p] end
   end)
  ->
  forall n: node_t do
    (alive[n] & is_destination(n)) -> delivered[n] = 1
  end;
