-- Adaptive VC reuse, ring of four routers

const
  ROUTER_COUNT: 4;
  DEPTH: 2;

  -- Packet lengths offered. The reuse rule is argued for DEPTH + 1 flits.
  MIN_LENGTH: 1;
  MAX_LENGTH: 3;

  -- Grant rule of an adaptive output VC on a ring link. 0 is the shipped
  -- rule (free, and every head sent on it reported or every credit back).
  -- 1 grants the VC again as soon as the previous tail has been sent.
  REUSE_RULE: 0;

  -- 1 grants an adaptive VC on a ring link only with a credit, as the router
  -- does. 0 lets a grant use a credit view one cycle old, with no credit left.
  CREDIT_AT_GRANT: 1;

  -- Route length in hops, from the source to its destination
  MIN_HOPS: 3;
  MAX_HOPS: 3;

  -- Router r sends a packet when r is a multiple of this
  SENDER_STEP: 2;

type
  RouterT: 0..ROUTER_COUNT - 1;
  -- Each router sends one packet, named by its source
  PacketT: RouterT;
  IndexT: 0..MAX_LENGTH - 1;
  LengthT: 1..MAX_LENGTH;
  HopT: MIN_HOPS..MAX_HOPS;
  OfferT: MIN_LENGTH..MAX_LENGTH;
  FlitCountT: 0..MAX_LENGTH;
  SlotT: 0..DEPTH - 1;
  DepthT: 0..DEPTH;
  HeadCountT: 0..DEPTH + 2;

  PacketStateT: enum { ACTIVE, DONE };
  InputT: enum { FROM_LOCAL, FROM_ADAPTIVE, FROM_ESCAPE };

  -- AWAY is the escape path that leaves the ring the other way
  RouteT: enum { NONE, ADAPTIVE, ESCAPE, AWAY, EJECT };

  FlitRec: record
    packet: PacketT;
    index: IndexT;
  end;

  -- Input VC buffer at the downstream router, with its receive check
  BufferRec: record
    count: DepthT;
    flit: array[SlotT] of FlitRec;
    route: RouteT;
    receiving: boolean;
    rx_packet: PacketT;
    rx_next: IndexT;
  end;

  -- Returns travel in order, and each remembers whether it is a head's credit
  AdaptiveLinkRec: record
    buffer: BufferRec;
    credit: DepthT;
    returns: DepthT;
    head_return: array[SlotT] of boolean;
    unreported: HeadCountT;
    reports: HeadCountT;
  end;

  EscapeLinkRec: record
    buffer: BufferRec;
    credit: DepthT;
  end;

  LocalRec: record
    busy: boolean;
    sent: FlitCountT;
    route: RouteT;
  end;

  PacketRec: record
    state: PacketStateT;
    destination: RouterT;
    length: LengthT;
    delivered: FlitCountT;
  end;

var
  -- Link r runs from router r to router r + 1. The escape ring is cut at
  -- link 3, so escape links exist for r = 0 to 2 only.
  adaptive: array[RouterT] of AdaptiveLinkRec;
  escape: array[0..ROUTER_COUNT - 2] of EscapeLinkRec;
  local: array[RouterT] of LocalRec;
  packet: array[PacketT] of PacketRec;

  -- Helpers

function next(r: RouterT): RouterT;
begin
  return (r + 1) % ROUTER_COUNT;
end;

function previous(r: RouterT): RouterT;
begin
  return (r + ROUTER_COUNT - 1) % ROUTER_COUNT;
end;

function has_input(r: RouterT; k: InputT): boolean;
begin
  return k != FROM_ESCAPE | r != 0;
end;

function is_tail(f: FlitRec): boolean;
begin
  return f.index = packet[f.packet].length - 1;
end;

function occupied(r: RouterT; k: InputT): boolean;
begin
  switch k
  case FROM_LOCAL:
    return local[r].busy;
  case FROM_ADAPTIVE:
    return adaptive[previous(r)].buffer.count > 0;
  else
    return escape[r - 1].buffer.count > 0;
  endswitch;
end;

function front_packet(r: RouterT; k: InputT): PacketT;
begin
  switch k
  case FROM_LOCAL:
    return r;
  case FROM_ADAPTIVE:
    return adaptive[previous(r)].buffer.flit[0].packet;
  else
    return escape[r - 1].buffer.flit[0].packet;
  endswitch;
end;

function front_index(r: RouterT; k: InputT): IndexT;
begin
  switch k
  case FROM_LOCAL:
    return local[r].sent;
  case FROM_ADAPTIVE:
    return adaptive[previous(r)].buffer.flit[0].index;
  else
    return escape[r - 1].buffer.flit[0].index;
  endswitch;
end;

function destination_of(r: RouterT; k: InputT): RouterT;
begin
  return packet[front_packet(r, k)].destination;
end;

function route_of(r: RouterT; k: InputT): RouteT;
begin
  switch k
  case FROM_LOCAL:
    return local[r].route;
  case FROM_ADAPTIVE:
    return adaptive[previous(r)].buffer.route;
  else
    return escape[r - 1].buffer.route;
  endswitch;
end;

procedure set_route(r: RouterT; k: InputT; route: RouteT);
begin
  switch k
  case FROM_LOCAL:
    local[r].route := route;
  case FROM_ADAPTIVE:
    adaptive[previous(r)].buffer.route := route;
  else
    escape[r - 1].buffer.route := route;
  endswitch;
end;

-- Any input of router r holding output route
function output_busy(r: RouterT; route: RouteT): boolean;
begin
  return exists k: InputT do
    has_input(r, k) & route_of(r, k) = route
  endexists;
end;

-- Escape port of the table, the next ring link or the way off the ring
function escape_route(r: RouterT; d: RouterT): RouteT;
begin
  if r < d then
    return ESCAPE;
  else
    return AWAY;
  endif;
end;

function adaptive_grantable(r: RouterT): boolean;
begin
  alias l: adaptive[r] do
    if output_busy(r, ADAPTIVE) then
      return false;
    endif;
    if REUSE_RULE = 1 then
      return true;
    endif;
    return l.unreported = 0 | l.credit = DEPTH;
  endalias;
end;

-- Selection may see credits one cycle old, so a head can be granted an
-- adaptive VC whose last credit was just taken. It falls back only when
-- no adaptive VC qualifies with a credit.
function adaptive_qualifies(r: RouterT): boolean;
begin
  return adaptive_grantable(r) & adaptive[r].credit > 0;
end;

function head_waiting(r: RouterT; k: InputT): boolean;
begin
  if !has_input(r, k) then
    return false;
  endif;
  if !occupied(r, k) | route_of(r, k) != NONE then
    return false;
  endif;
  return front_index(r, k) = 0;
end;

-- Write a flit into a buffer and check its place in the packet
procedure push(var b: BufferRec; f: FlitRec);
begin
  if b.count = DEPTH then
    error "flit written into a full buffer";
  endif;
  if b.receiving then
    if f.packet != b.rx_packet | f.index != b.rx_next then
      error "flits interleaved or out of order on a VC";
    endif;
  elsif f.index != 0 then
    error "body flit without its head on a VC";
  endif;
  b.flit[b.count] := f;
  b.count := b.count + 1;
  if is_tail(f) then
    b.receiving := false;
    undefine b.rx_packet;
    undefine b.rx_next;
  else
    b.receiving := true;
    b.rx_packet := f.packet;
    b.rx_next := f.index + 1;
  endif;
end;

procedure pop(var b: BufferRec);
begin
  for s: SlotT do
    if s + 1 < b.count then
      b.flit[s] := b.flit[s + 1];
    endif;
  endfor;
  b.count := b.count - 1;
  undefine b.flit[b.count];
end;

-- Take the front flit out of an input and return its credit
procedure take(r: RouterT; k: InputT; head: boolean);
var
  p: PacketT;
begin
  switch k
  case FROM_LOCAL:
    p := r;
    local[r].sent := local[r].sent + 1;
    if local[r].sent = packet[p].length then
      local[r].busy := false;
      local[r].sent := 0;
      local[r].route := NONE;
    endif;
  case FROM_ADAPTIVE:
    alias l: adaptive[previous(r)] do
      pop(l.buffer);
      l.head_return[l.returns] := head;
      l.returns := l.returns + 1;
    endalias;
  else
    pop(escape[r - 1].buffer);
    escape[r - 1].credit := escape[r - 1].credit + 1;
  endswitch;
end;

-- Send the front flit of an input on its route
procedure forward(r: RouterT; k: InputT);
var
  f: FlitRec;
  route: RouteT;
begin
  f.packet := front_packet(r, k);
  f.index := front_index(r, k);
  route := route_of(r, k);
  switch route
  case ADAPTIVE:
    assert adaptive[r].credit > 0 "adaptive flit sent without a credit";
    push(adaptive[r].buffer, f);
    adaptive[r].credit := adaptive[r].credit - 1;
    if f.index = 0 then
      adaptive[r].unreported := adaptive[r].unreported + 1;
    endif;
  case ESCAPE:
    assert escape[r].credit > 0 "escape flit sent without a credit";
    push(escape[r].buffer, f);
    escape[r].credit := escape[r].credit - 1;
  case EJECT, AWAY:
    alias p: packet[f.packet] do
      if f.index != p.delivered then
        error "flit consumed out of order";
      endif;
      if route = EJECT & p.destination != r then
        error "packet ejected away from its destination";
      endif;
      p.delivered := p.delivered + 1;
    endalias;
  else
    error "flit sent without a route";
  endswitch;

  -- Release the output after the tail
  take(r, k, f.index = 0);
  if is_tail(f) then
    set_route(r, k, NONE);
    if route = EJECT | route = AWAY then
      undefine packet[f.packet];
      packet[f.packet].state := DONE;
    endif;
  endif;
end;

function can_forward(r: RouterT; k: InputT): boolean;
begin
  if !has_input(r, k) then
    return false;
  endif;
  if !occupied(r, k) then
    return false;
  endif;

  -- One credit per VC is in flight at a time, as on the credit register
  if k = FROM_ADAPTIVE & adaptive[previous(r)].returns > 0 then
    return false;
  endif;

  switch route_of(r, k)
  case ADAPTIVE:
    return adaptive[r].credit > 0;
  case ESCAPE:
    return escape[r].credit > 0;
  case EJECT, AWAY:
    return true;
  else
    return false;
  endswitch;
end;

-- Grant an output to a waiting head and report it upstream
procedure allocate(r: RouterT; k: InputT; route: RouteT);
begin
  set_route(r, k, route);
  if k = FROM_ADAPTIVE then
    adaptive[previous(r)].reports := adaptive[previous(r)].reports + 1;
  endif;
  if can_forward(r, k) then
    forward(r, k);
  endif;
end;

-- Allocated heads downstream of link l whose credit has not come back
function heads_owed(l: RouterT): HeadCountT;
var
  total: HeadCountT;
begin
  total := 0;
  alias a: adaptive[l] do
    for s: SlotT do
      if s < a.returns then
        if a.head_return[s] then
          total := total + 1;
        endif;
      endif;
    endfor;
    if a.buffer.count > 0 & a.buffer.route != NONE & a.buffer.flit[0].index = 0 then
      total := total + 1;
    endif;
  endalias;
  return total;
end;

function heads_in_flight(l: RouterT): HeadCountT;
var
  total: HeadCountT;
begin
  total := 0;
  alias a: adaptive[l] do
    for s: SlotT do
      if s < a.returns then
        if a.head_return[s] then
          total := total + 1;
        endif;
      endif;
    endfor;
  endalias;
  return total;
end;

function heads_waiting(l: RouterT): HeadCountT;
var
  total: HeadCountT;
begin
  total := 0;
  alias b: adaptive[l].buffer do
    for s: SlotT do
      if s < b.count then
        if b.flit[s].index = 0 & (s > 0 | b.route = NONE) then
          total := total + 1;
        endif;
      endif;
    endfor;
  endalias;
  return total;
end;

function all_done(): boolean;
begin
  return forall p: PacketT do
    packet[p].state = DONE
  endforall;
end;

-- Reset, with every packet waiting at its source

-- A packet offered later behaves as one that waits at its local port, so
-- every packet is offered at reset with its hop count and length.
ruleset h0: HopT; h1: HopT; h2: HopT; h3: HopT; n0: OfferT; n1: OfferT; n2: OfferT; n3: OfferT do
  startstate "reset" begin
    for r: RouterT do
      undefine adaptive[r];
      adaptive[r].buffer.count := 0;
      adaptive[r].buffer.route := NONE;
      adaptive[r].buffer.receiving := false;
      adaptive[r].credit := DEPTH;
      adaptive[r].returns := 0;
      adaptive[r].unreported := 0;
      adaptive[r].reports := 0;
      local[r].busy := true;
      local[r].sent := 0;
      local[r].route := NONE;
      packet[r].state := ACTIVE;
      packet[r].delivered := 0;
    endfor;
    for r: 0..ROUTER_COUNT - 2 do
      undefine escape[r];
      escape[r].buffer.count := 0;
      escape[r].buffer.route := NONE;
      escape[r].buffer.receiving := false;
      escape[r].credit := DEPTH;
    endfor;
    packet[0].destination := h0;
    packet[1].destination := (1 + h1) % ROUTER_COUNT;
    packet[2].destination := (2 + h2) % ROUTER_COUNT;
    packet[3].destination := (3 + h3) % ROUTER_COUNT;
    packet[0].length := n0;
    packet[1].length := n1;
    packet[2].length := n2;
    packet[3].length := n3;

    -- Retire the packets of silent routers
    for r: RouterT do
      if r % SENDER_STEP != 0 then
        undefine packet[r];
        packet[r].state := DONE;
        local[r].busy := false;
      endif;
    endfor;
  end;
endruleset;

-- Head at the front of an input is allocated

ruleset r: RouterT; k: InputT do
  rule "take adaptive" head_waiting(r, k) & k != FROM_ESCAPE & destination_of(r, k) != r & adaptive_grantable(r) &
      (CREDIT_AT_GRANT = 0 | adaptive[r].credit > 0) ==> begin
    allocate(r, k, ADAPTIVE);
  end;

  -- The patience counter has run out when this fires, so it needs no
  -- value here. A head falls back only while no adaptive VC qualifies.
  rule "take escape" head_waiting(r, k) & destination_of(r, k) != r & (k = FROM_ESCAPE | !adaptive_qualifies(r)) & !output_busy(r, escape_route(r, destination_of(r, k))) ==> begin
    allocate(r, k, escape_route(r, destination_of(r, k)));
  end;

  rule "eject" head_waiting(r, k) & destination_of(r, k) = r ==> begin
    allocate(r, k, EJECT);
  end;

  rule "forward" can_forward(r, k) & !head_waiting(r, k) ==> begin
    forward(r, k);
  end;
endruleset;

-- Credits and reports arrive upstream

ruleset l: RouterT do
  rule "adaptive credit" adaptive[l].returns > 0 ==>
  var
    head: boolean;
  begin
    alias a: adaptive[l] do
      head := a.head_return[0];

      -- A head's report arrives no later than its credit
      if head & a.reports = heads_owed(l) then
        a.reports := a.reports - 1;
        a.unreported := a.unreported - 1;
      endif;

      for s: SlotT do
        if s + 1 < a.returns then
          a.head_return[s] := a.head_return[s + 1];
        endif;
      endfor;
      a.returns := a.returns - 1;
      undefine a.head_return[a.returns];
      a.credit := a.credit + 1;
    endalias;
  end;

  -- A report is registered like the credit and travels with its head's
  -- credit. It arrives alone only while its head still waits downstream.
  rule "report" adaptive[l].reports > 0 & adaptive[l].reports + heads_in_flight(l) = heads_owed(l) & heads_in_flight(l) = 0 ==> begin
    adaptive[l].reports := adaptive[l].reports - 1;
    adaptive[l].unreported := adaptive[l].unreported - 1;
  end;
endruleset;

-- Stutter once every packet has left, so that any other state with no rule
-- enabled is reported as a deadlock.
rule "finished" all_done() ==> begin
end;

-- Invariants

invariant "adaptive credits match the free buffer space" forall l: RouterT do
  adaptive[l].credit + adaptive[l].returns + adaptive[l].buffer.count = DEPTH
endforall;

invariant "escape credits match the free buffer space" forall l: 0..ROUTER_COUNT - 2 do
  escape[l].credit + escape[l].buffer.count = DEPTH
endforall;

invariant "at most one unreported head per adaptive VC" REUSE_RULE = 1 | forall l: RouterT do
  adaptive[l].unreported <= 1
endforall;

invariant "full credits imply no outstanding report" forall l: RouterT do
  adaptive[l].credit = DEPTH -> (adaptive[l].unreported = 0 & adaptive[l].reports = 0)
endforall;

invariant "every unreported head waits downstream or has its report in flight" forall l: RouterT do
  adaptive[l].unreported = adaptive[l].reports + heads_waiting(l)
endforall;
