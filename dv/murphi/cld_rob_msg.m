-- Initiator ordering, message level

const
  ID_COUNT: 2;
  ADDR_COUNT: 2;
  SLOT_COUNT: 2;
  ENTRY_COUNT: 2;
  BURST_BUDGET: 4;
  CHUNK_BUDGET: 4;
  CHUNK_MAX: 2;
  NET_SIZE: 4;

  -- Ordering rules under test. Clear one to reproduce its counterexample.
  READ_HOLD: true;
  WRITE_HOLD: true;
  SPLIT_IN_ORDER: true;

  -- Access point 1 is routed (0), unroutable (1) or answers every access
  -- with SLVERR (2). Run the model once for each, because one run over all
  -- three does not finish in five minutes.
  AP1_PATH: 0;

type
  IdT: scalarset(ID_COUNT);
  AddrT: 0..ADDR_COUNT - 1;
  BurstT: 0..BURST_BUDGET - 1;
  BurstCountT: 0..BURST_BUDGET;
  ChunkT: 0..CHUNK_MAX - 1;
  ChunkCountT: 0..CHUNK_MAX;
  SlotT: 0..SLOT_COUNT - 1;
  EntryT: 0..ENTRY_COUNT - 1;
  VersionT: 0..BURST_BUDGET * CHUNK_MAX;
  OrderT: -1..BURST_BUDGET * CHUNK_MAX;
  NetT: scalarset(NET_SIZE);

  KindT: enum { READ, WRITE };
  ShapeT: enum { SINGLE_0, SINGLE_1, INCR_01, FIXED_0 };
  PathT: enum { ROUTED, UNROUTABLE, FAILING };
  RespT: enum { OKAY, SLVERR, DECERR };
  ChunkStateT: enum { UNSENT, SENT, ANSWERED, RELEASED };
  SlotStateT: enum { FREE, WAITING, ARRIVED };
  PacketKindT: enum { READ_REQ, WRITE_REQ, READ_RSP, WRITE_RSP };

  -- Address a is its own 128-byte block and decodes to access point a.
  BurstRec: record
    done: boolean;
    kind: KindT;
    id: IdT;
    count: ChunkCountT;
    split: ChunkCountT;
    addr: array[ChunkT] of AddrT;
    state: array[ChunkT] of ChunkStateT;
    slot: array[ChunkT] of SlotT;
    entry: EntryT;
    resp: array[ChunkT] of RespT;
    floor: array[ChunkT] of VersionT;
    written: array[ChunkT] of VersionT;
  end;

  SlotRec: record
    state: SlotStateT;
    burst: BurstT;
    chunk: ChunkT;
    resp: RespT;
    data: VersionT;
  end;

  EntryRec: record
    busy: boolean;
    burst: BurstT;
    answered: array[ChunkT] of boolean;
    resp: RespT;
  end;

  -- The burst, chunk and id fields of a packet serve only the checks.
  Packet: record
    valid: boolean;
    kind: PacketKindT;
    ap: AddrT;
    slot: SlotT;
    entry: EntryT;
    burst: BurstT;
    chunk: ChunkT;
    id: IdT;
    resp: RespT;
    data: VersionT;
  end;

var
  burst: array[BurstT] of BurstRec;
  issued: BurstCountT;
  chunks_issued: 0..CHUNK_BUDGET;
  slot: array[SlotT] of SlotRec;
  entry: array[EntryT] of EntryRec;
  net: array[NetT] of Packet;
  r_busy: boolean;
  r_burst: BurstT;
  path: array[AddrT] of PathT;
  mem: array[AddrT] of VersionT;
  last_write: array[AddrT] of array[IdT] of OrderT;
  floor: array[AddrT] of VersionT;
  seen: array[IdT] of array[AddrT] of VersionT;

  -- Helpers

function worse(a: RespT; b: RespT): RespT;
begin
  if a = DECERR | b = DECERR then
    return DECERR;
  elsif a = SLVERR | b = SLVERR then
    return SLVERR;
  else
    return OKAY;
  endif;
end;

function burst_done(b: BurstT): boolean;
begin
  return b < issued & burst[b].done;
end;

function burst_open(b: BurstT): boolean;
begin
  return b < issued & !burst[b].done;
end;

function head(id: IdT; kind: KindT): BurstCountT;
begin
  for b: BurstT do
    if burst_open(b) then
      if burst[b].id = id & burst[b].kind = kind then
        return b;
      endif;
    endif;
  endfor;
  return BURST_BUDGET;
end;

function next_chunk(b: BurstT): ChunkCountT;
begin
  for c: ChunkT do
    if c < burst[b].count & burst[b].state[c] != RELEASED then
      return c;
    endif;
  endfor;
  return CHUNK_MAX;
end;

function order_key(b: BurstT; c: ChunkT): OrderT;
begin
  return b * CHUNK_MAX + c;
end;

-- Hold a chunk while an earlier same-ID chunk of its kind to the same block
-- has not answered. Blocks and bytes coincide here, so one rule fits both.
function held(b: BurstT; c: ChunkT): boolean;
begin
  if burst[b].kind = READ & !READ_HOLD then
    return false;
  endif;
  if burst[b].kind = WRITE & !WRITE_HOLD then
    return false;
  endif;
  for p: BurstT do
    if p <= b & burst_open(p) then
      if burst[p].id = burst[b].id & burst[p].kind = burst[b].kind then
        for q: ChunkT do
          if q < burst[p].split & order_key(p, q) < order_key(b, c) & burst[p].addr[q] = burst[b].addr[c] & burst[p].state[q] = SENT then
            return true;
          endif;
        endfor;
      endif;
    endif;
  endfor;
  return false;
end;

-- Split one burst at a time per kind, or one per ID and kind.
function split_turn(b: BurstT): boolean;
begin
  for p: BurstT do
    if p < b & burst_open(p) then
      if burst[p].kind = burst[b].kind & burst[p].split < burst[p].count & (SPLIT_IN_ORDER | burst[p].id = burst[b].id) then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function free_slot(): SlotT;
begin
  for s: SlotT do
    if slot[s].state = FREE then
      return s;
    endif;
  endfor;
  error "no free slot";
end;

function has_free_slot(): boolean;
begin
  return exists s: SlotT do
    slot[s].state = FREE
  endexists;
end;

function free_entry(): EntryT;
begin
  for e: EntryT do
    if !entry[e].busy then
      return e;
    endif;
  endfor;
  error "no free write entry";
end;

function has_free_entry(): boolean;
begin
  return exists e: EntryT do
    !entry[e].busy
  endexists;
end;

procedure send(kind: PacketKindT; b: BurstT; c: ChunkT);
var
  placed: boolean;
begin
  placed := false;
  for n: NetT do
    if !placed & !net[n].valid then
      net[n].valid := true;
      net[n].kind := kind;
      net[n].ap := burst[b].addr[c];
      net[n].burst := b;
      net[n].chunk := c;
      net[n].id := burst[b].id;
      if kind = READ_REQ then
        net[n].slot := burst[b].slot[c];
      else
        net[n].entry := burst[b].entry;
      endif;
      placed := true;
    endif;
  endfor;
  assert placed "network full";
end;

function sent_count(): 0..BURST_BUDGET * CHUNK_MAX;
var
  total: 0..BURST_BUDGET * CHUNK_MAX;
begin
  total := 0;
  for b: BurstT do
    for c: ChunkT do
      if burst_open(b) then
        if c < burst[b].count & burst[b].state[c] = SENT then
          total := total + 1;
        endif;
      endif;
    endfor;
  endfor;
  return total;
end;

function packet_count(): 0..NET_SIZE;
var
  total: 0..NET_SIZE;
begin
  total := 0;
  for n: NetT do
    if net[n].valid then
      total := total + 1;
    endif;
  endfor;
  return total;
end;

function all_done(): boolean;
begin
  return (issued = BURST_BUDGET | chunks_issued = CHUNK_BUDGET) & forall b: BurstT do
    b >= issued | burst_done(b) endforall;
  end;

  -- Reset

  startstate "reset" begin
    for b: BurstT do
      undefine burst[b];
    endfor;
    issued := 0;
    chunks_issued := 0;
    for s: SlotT do
      undefine slot[s];
      slot[s].state := FREE;
    endfor;
    for e: EntryT do
      undefine entry[e];
      entry[e].busy := false;
    endfor;
    for n: NetT do
      undefine net[n];
      net[n].valid := false;
    endfor;
    r_busy := false;
    undefine r_burst;
    path[0] := ROUTED;
    switch AP1_PATH
    case 0:
      path[1] := ROUTED;
    case 1:
      path[1] := UNROUTABLE;
    else
      path[1] := FAILING;
    endswitch;
    for a: AddrT do
      mem[a] := 0;
      floor[a] := 0;
      for i: IdT do
        last_write[a][i] := -1;
        seen[i][a] := 0;
      endfor;
    endfor;
  end;

  -- Master issues a burst

  ruleset id: IdT;
  kind: KindT;
  shape: ShapeT do
    rule "issue" issued < BURST_BUDGET & chunks_issued + (shape = SINGLE_0 | shape = SINGLE_1 ? 1 : 2) <= CHUNK_BUDGET ==> begin
      alias nb : burst[issued] do
        nb.done := false;
        nb.kind := kind;
        nb.id := id;
        nb.split := 0;

        -- Set chunk addresses
        switch shape
        case SINGLE_0:
          nb.count := 1;
          nb.addr[0] := 0;
        case SINGLE_1:
          nb.count := 1;
          nb.addr[0] := 1;
        case INCR_01:
          nb.count := 2;
          nb.addr[0] := 0;
          nb.addr[1] := 1;
        case FIXED_0:
          nb.count := 2;
          nb.addr[0] := 0;
          nb.addr[1] := 0;
        endswitch;

        -- Record what a read must at least see
        for c: ChunkT do
          if c < nb.count then
            nb.state[c] := UNSENT;
            if kind = READ then
              nb.floor[c] := floor[nb.addr[c]];
            endif;
          endif;
        endfor;
      endalias;
      issued := issued + 1;
      chunks_issued := chunks_issued + burst[issued - 1].count;
    end;
  endruleset;

  -- Initiator reserves and injects a chunk

  ruleset b: BurstT do
    rule "split read" burst_open(b) & burst[b].kind = READ & burst[b].split < burst[b].count & split_turn(b) & has_free_slot() & !held(b, burst[b].split) ==>
    var
      c: ChunkT;
      s: SlotT;
    begin
      c := burst[b].split;
      s := free_slot();
      slot[s].state := WAITING;
      slot[s].burst := b;
      slot[s].chunk := c;
      burst[b].slot[c] := s;
      burst[b].split := c + 1;

      -- Answer an unroutable chunk in place
      if path[burst[b].addr[c]] != UNROUTABLE then
        burst[b].state[c] := SENT;
        send(READ_REQ, b, c);
      else
        slot[s].state := ARRIVED;
        slot[s].resp := DECERR;
        burst[b].state[c] := ANSWERED;
        burst[b].resp[c] := DECERR;
      endif;
    end;

    rule "split write" burst_open(b) & burst[b].kind = WRITE & burst[b].split < burst[b].count & split_turn(b) & (burst[b].split > 0 | has_free_entry()) & !held(b, burst[b].split) ==>
    var
      c: ChunkT;
      e: EntryT;
    begin
      c := burst[b].split;

      -- Reserve the entry with the first chunk
      if c = 0 then
        e := free_entry();
        entry[e].busy := true;
        entry[e].burst := b;
        entry[e].resp := OKAY;
        for k: ChunkT do
          entry[e].answered[k] := false;
        endfor;
        burst[b].entry := e;
      else
        e := burst[b].entry;
      endif;
      burst[b].split := c + 1;

      if path[burst[b].addr[c]] != UNROUTABLE then
        burst[b].state[c] := SENT;
        send(WRITE_REQ, b, c);
      else
        entry[e].answered[c] := true;
        entry[e].resp := DECERR;
        burst[b].state[c] := ANSWERED;
        burst[b].resp[c] := DECERR;
      endif;
    end;
  endruleset;

  -- Target executes a request

  ruleset n: NetT do
    rule "target" net[n].valid & (net[n].kind = READ_REQ | net[n].kind = WRITE_REQ) ==>
    var
      a: AddrT;
      key: OrderT;
      fail: boolean;
    begin
      alias p: net[n] do
        a := p.ap;
        fail := path[a] = FAILING;
        if fail then
          p.resp := SLVERR;
        else
          p.resp := OKAY;
        endif;

        if p.kind = READ_REQ then
          if !fail then
            p.data := mem[a];
          endif;
          p.kind := READ_RSP;
        else
          -- Check same-ID write order at the memory
          if !fail then
            key := order_key(p.burst, p.chunk);
            if key <= last_write[a][p.id] then
              error "same-ID writes to one block executed out of order";
            endif;
            last_write[a][p.id] := key;
            mem[a] := mem[a] + 1;
            p.data := mem[a];
          endif;
          p.kind := WRITE_RSP;
        endif;
      endalias;
    end;
  endruleset;

  -- Reorder buffer takes a response

  ruleset n: NetT do
    rule "eject" net[n].valid & (net[n].kind = READ_RSP | net[n].kind = WRITE_RSP) ==> begin
      alias p: net[n] do
        if p.kind = READ_RSP then
          alias t: slot[p.slot] do
            if t.state != WAITING then
              error "read response for a slot that is not waiting";
            endif;
            if t.burst != p.burst | t.chunk != p.chunk then
              error "read response reached a reallocated slot";
            endif;
            t.state := ARRIVED;
            t.resp := p.resp;
            if p.resp = OKAY then
              t.data := p.data;
            endif;
          endalias;
        else
          alias t: entry[p.entry] do
            if !t.busy | t.burst != p.burst then
              error "write response for an entry it does not own";
            endif;
            if t.answered[p.chunk] then
              error "second write response for one chunk";
            endif;
            t.answered[p.chunk] := true;
            t.resp := worse(t.resp, p.resp);
          endalias;
          if p.resp = OKAY then
            burst[p.burst].written[p.chunk] := p.data;
          endif;
        endif;
        burst[p.burst].state[p.chunk] := ANSWERED;
        burst[p.burst].resp[p.chunk] := p.resp;
      endalias;
      undefine net[n];
      net[n].valid := false;
    end;
  endruleset;

  -- Reorder buffer releases read data

  ruleset s: SlotT do
    rule "release read" slot[s].state = ARRIVED & head(burst[slot[s].burst].id, READ) = slot[s].burst & next_chunk(slot[s].burst) = slot[s].chunk & (!r_busy | r_burst = slot[s].burst) ==>
    var
      b: BurstT;
      c: ChunkT;
      a: AddrT;
      id: IdT;
      last: boolean;
    begin
      b := slot[s].burst;
      c := slot[s].chunk;
      a := burst[b].addr[c];
      id := burst[b].id;

      -- Release beats in chunk order
      for k: ChunkT do
        if k < c & burst[b].state[k] != RELEASED then
          error "read beat released ahead of an earlier beat";
        endif;
      endfor;
      for k: ChunkT do
        if k = c & burst[b].resp[k] != slot[s].resp then
          error "read beat carries another chunk's response";
        endif;
      endfor;

      -- Check the value against program order
      if slot[s].resp = OKAY then
        if slot[s].data < burst[b].floor[c] then
          error "read missed a write whose response had returned";
        endif;
        if slot[s].data < seen[id][a] then
          error "same-ID reads of one address went backwards";
        endif;
        seen[id][a] := slot[s].data;
      endif;

      burst[b].state[c] := RELEASED;
      undefine burst[b].slot[c];
      undefine burst[b].resp[c];
      undefine burst[b].floor[c];
      undefine slot[s];
      slot[s].state := FREE;

      -- Hold the R channel until the burst's last beat
      last := c + 1 = burst[b].count;
      if last then
        undefine burst[b];
        burst[b].done := true;
        r_busy := false;
        undefine r_burst;
      else
        r_busy := true;
        r_burst := b;
      endif;
    end;
  endruleset;

  -- Reorder buffer releases a write response

  ruleset e: EntryT do
    rule "release write" entry[e].busy & head(burst[entry[e].burst].id, WRITE) = entry[e].burst & forall k: ChunkT do
      k >= burst[entry[e].burst].count | entry[e].answered[k] endforall ==>
      var
        b: BurstT;
        merged: RespT;
      begin
        b := entry[e].burst;

        -- Check the merged response
        merged := OKAY;
        for k: ChunkT do
          if k < burst[b].count then
            merged := worse(merged, burst[b].resp[k]);
          endif;
        endfor;
        if merged != entry[e].resp then
          error "write response is not the most severe of its chunks";
        endif;

        -- Publish the burst to later reads
        for k: ChunkT do
          if k < burst[b].count then
            if merged = OKAY & burst[b].written[k] > floor[burst[b].addr[k]] then
              floor[burst[b].addr[k]] := burst[b].written[k];
            endif;
          endif;
        endfor;
        undefine burst[b];
        burst[b].done := true;
        undefine entry[e];
        entry[e].busy := false;
      end;
    endruleset;

    -- Invariants

    invariant "every sent chunk has exactly one packet" sent_count() = packet_count();

    invariant "every sent read chunk holds its slot" forall b: BurstT do
      forall c: ChunkT do
        (burst_open(b) & c < burst[b].count & burst[b].kind = READ & (burst[b].state[c] = SENT | burst[b].state[c] = ANSWERED)) -> (slot[burst[b].slot[c]].state != FREE & slot[burst[b].slot[c]].burst = b & slot[burst[b].slot[c]].chunk = c) endforall endforall;

        invariant "every busy slot belongs to one chunk" forall s: SlotT do
          slot[s].state != FREE -> (burst_open(slot[s].burst) & burst[slot[s].burst].slot[slot[s].chunk] = s & burst[slot[s].burst].state[slot[s].chunk] != RELEASED & burst[slot[s].burst].state[slot[s].chunk] != UNSENT) endforall;

          invariant "every open write burst holds its entry" forall b: BurstT do
            (burst_open(b) & burst[b].kind = WRITE & burst[b].split > 0) -> (entry[burst[b].entry].busy & entry[burst[b].entry].burst = b) endforall;

            -- Stutter once every burst is done, so that any other state with no rule
            -- enabled is reported as a deadlock.
            rule "finished" all_done() ==> begin
            end;
