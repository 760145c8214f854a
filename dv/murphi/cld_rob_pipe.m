-- Reorder buffer pipeline, cycle level

const
  ID_COUNT: 2;
  SLOT_COUNT: 3;
  ENTRY_COUNT: 2;
  WORD_COUNT: 2;
  CHUNK_MAX: 2;
  READ_BUDGET: 3;
  WRITE_BUDGET: 2;

  -- Bursts the tile offers in one run, at most the budgets above. Run the
  -- model once with reads and once with writes, because both together do not
  -- finish in five minutes.
  READ_LIMIT: 3;
  WRITE_LIMIT: 0;

  -- List update when one ID pops its head and appends in the same cycle.
  -- Clear to reproduce the lost-append counterexample.
  LIST_BYPASS: true;

  -- During a tile reset, drop the R lock once the locked ID's list is
  -- empty. Clear to reproduce the tile-reset lock-up.
  CUT_UNLOCK: true;

type
  IdT: 0..ID_COUNT - 1;
  SlotT: 0..SLOT_COUNT - 1;
  EntryT: 0..ENTRY_COUNT - 1;
  WordT: 0..WORD_COUNT - 1;
  WordCountT: 0..WORD_COUNT;
  ChunkT: 0..CHUNK_MAX - 1;
  ChunkCountT: 0..CHUNK_MAX;
  ReadT: 0..READ_BUDGET - 1;
  ReadCountT: 0..READ_BUDGET;
  WriteT: 0..WRITE_BUDGET - 1;
  WriteCountT: 0..WRITE_BUDGET;
  BeatCountT: 0..CHUNK_MAX * WORD_COUNT;

  KindT: enum { NONE, READ, WRITE };
  PhaseT: enum { RUNNING, IN_RESET, CLOSED };
  BurstStateT: enum { OPEN, DONE, DROPPED };

  -- Delivery choice: 0 none, then one per slot, then one per entry
  DeliverT: 0..SLOT_COUNT + ENTRY_COUNT;

  SlotRec: record
    busy: boolean;
    id: IdT;
    last: boolean;
    inflight: boolean;
    arrived: array[WordT] of boolean;
    next: SlotT;
    burst: ReadT;
    chunk: ChunkT;
  end;

  EntryRec: record
    busy: boolean;
    id: IdT;
    sent: ChunkCountT;
    answered: ChunkCountT;
    closed: boolean;
    next: EntryT;
    burst: WriteT;
  end;

  ListRec: record
    empty: boolean;
    head: 0..SLOT_COUNT - 1;
    tail: 0..SLOT_COUNT - 1;
  end;

  WriteListRec: record
    empty: boolean;
    head: EntryT;
    tail: EntryT;
  end;

  -- Data tags let a read check which chunk wrote the word
  TagRec: record
    burst: ReadT;
    chunk: ChunkT;
  end;

  ReadGhost: record
    state: BurstStateT;
    id: IdT;
    length: ChunkCountT;
    got: BeatCountT;
  end;

  WriteGhost: record
    state: BurstStateT;
    id: IdT;
  end;

var
  -- Splitter
  split_busy: boolean;
  split_kind: KindT;
  split_id: IdT;
  split_length: ChunkCountT;
  split_next: ChunkCountT;
  split_read: ReadT;
  split_write: WriteT;
  split_entry: EntryT;

  -- Tables
  slot: array[SlotT] of SlotRec;
  entry: array[EntryT] of EntryRec;
  rlist: array[IdT] of ListRec;
  wlist: array[IdT] of WriteListRec;
  ram: array[SlotT] of array[WordT] of TagRec;

  -- Ejection
  eject_busy: boolean;
  eject_slot: SlotT;
  eject_word: WordT;

  -- R engine and output register
  r_lock: boolean;
  r_id: IdT;
  r_word: WordCountT;
  out_valid: boolean;
  out_slot: SlotT;
  out_word: WordT;
  out_tag: TagRec;
  out_id: IdT;
  out_last: boolean;

  -- B output register
  b_valid: boolean;
  b_entry: EntryT;

  -- Tile reset
  phase: PhaseT;
  reset_used: boolean;

  -- Master record
  reads: array[ReadT] of ReadGhost;
  read_count: ReadCountT;
  writes: array[WriteT] of WriteGhost;
  write_count: WriteCountT;
  parity: boolean;

  -- Helpers

function port_open(): boolean;
begin
  return phase = RUNNING;
end;

function discarding(): boolean;
begin
  return phase != RUNNING;
end;

function lists_empty(): boolean;
begin
  return forall i: IdT do
    rlist[i].empty & wlist[i].empty endforall;
  end;

  function all_done(): boolean;
  begin
    return read_count = READ_LIMIT & write_count = WRITE_LIMIT & !split_busy & lists_empty() & !out_valid & !b_valid & !eject_busy & phase = RUNNING;
  end;

  function slot_ready(s: SlotT; w: WordT): boolean;
  begin
    return slot[s].busy & slot[s].arrived[w];
  end;

  -- Check a beat at the master
  procedure master_read(tag: TagRec; w: WordT);
  var
    b: ReadT;
  begin
    b := tag.burst;
    if reads[b].state != OPEN then
      error "read beat for a burst that is not open";
    endif;
    for p: ReadT do
      if p < b & p < read_count then
        if reads[p].id = reads[b].id & reads[p].state = OPEN then
          error "read data out of per-ID order";
        endif;
      endif;
      if p != b & p < read_count then
        if reads[p].state = OPEN & reads[p].got > 0 then
          error "read bursts interleaved";
        endif;
      endif;
    endfor;
    if reads[b].got != tag.chunk * WORD_COUNT + w then
      error "read beat out of order inside its burst";
    endif;
    reads[b].got := reads[b].got + 1;
    if reads[b].got = reads[b].length * WORD_COUNT then
      reads[b].state := DONE;
    endif;
  end;

  procedure master_write(b: WriteT);
  begin
    if writes[b].state != OPEN then
      error "write response for a burst that is not open";
    endif;
    for p: WriteT do
      if p < b & p < write_count then
        if writes[p].id = writes[b].id & writes[p].state = OPEN then
          error "write response out of per-ID order";
        endif;
      endif;
    endfor;
    writes[b].state := DONE;
  end;

  procedure drop_open_bursts();
  begin
    for b: ReadT do
      if b < read_count then
        if reads[b].state = OPEN then
          reads[b].state := DROPPED;
        endif;
      endif;
    endfor;
    for b: WriteT do
      if b < write_count then
        if writes[b].state = OPEN then
          writes[b].state := DROPPED;
        endif;
      endif;
    endfor;
  end;

  function free_slot_count(): 0..SLOT_COUNT;
  var
    total: 0..SLOT_COUNT;
  begin
    total := 0;
    for s: SlotT do
      if !slot[s].busy then
        total := total + 1;
      endif;
    endfor;
    return total;
  end;

  function list_length(i: IdT): 0..SLOT_COUNT;
  var
    total: 0..SLOT_COUNT;
    s: SlotT;
    more: boolean;
  begin
    total := 0;
    if !rlist[i].empty then
      s := rlist[i].head;
      more := true;
      while more do
        total := total + 1;
        if s = rlist[i].tail | total = SLOT_COUNT then
          more := false;
        else
          s := slot[s].next;
        endif;
      endwhile;
    endif;
    return total;
  end;

  function busy_slots_of(i: IdT): 0..SLOT_COUNT;
  var
    total: 0..SLOT_COUNT;
  begin
    total := 0;
    for s: SlotT do
      if slot[s].busy then
        if slot[s].id = i then
          total := total + 1;
        endif;
      endif;
    endfor;
    return total;
  end;

  -- Pop and append in one cycle
  procedure update_read_list(i: IdT; pop: boolean; push: boolean; n: SlotT);
  var
    head: SlotT;
    tail: SlotT;
    empty: boolean;
  begin
    alias l: rlist[i] do
      empty := l.empty;
      if !empty then
        head := l.head;
        tail := l.tail;
      endif;

      -- Append at the tail
      if push then
        if empty then
          l.empty := false;
          l.head := n;
        else
          slot[tail].next := n;
        endif;
        l.tail := n;
      endif;

      -- Pop the head, taking the appended element when the list had one
      if pop then
        if head = tail then
          if push & LIST_BYPASS then
            l.head := n;
          else
            l.empty := true;
            undefine l.head;
            undefine l.tail;
          endif;
        else
          l.head := slot[head].next;
        endif;
      endif;
    endalias;
  end;

  procedure update_write_list(i: IdT; pop: boolean; push: boolean; n: EntryT);
  var
    head: EntryT;
    tail: EntryT;
    empty: boolean;
  begin
    alias l: wlist[i] do
      empty := l.empty;
      if !empty then
        head := l.head;
        tail := l.tail;
      endif;

      -- Append at the tail
      if push then
        if empty then
          l.empty := false;
          l.head := n;
        else
          entry[tail].next := n;
        endif;
        l.tail := n;
      endif;

      -- Pop the head, taking the appended element when the list had one
      if pop then
        if head = tail then
          if push & LIST_BYPASS then
            l.head := n;
          else
            l.empty := true;
            undefine l.head;
            undefine l.tail;
          endif;
        else
          l.head := entry[head].next;
        endif;
      endif;
    endalias;
  end;

  -- Reset

  startstate "reset" begin
    split_busy := false;
    undefine split_kind;
    undefine split_id;
    undefine split_length;
    undefine split_next;
    undefine split_read;
    undefine split_write;
    undefine split_entry;
    for s: SlotT do
      undefine slot[s];
      slot[s].busy := false;
      for w: WordT do
        undefine ram[s][w];
      endfor;
    endfor;
    for e: EntryT do
      undefine entry[e];
      entry[e].busy := false;
    endfor;
    for i: IdT do
      undefine rlist[i];
      rlist[i].empty := true;
      undefine wlist[i];
      wlist[i].empty := true;
    endfor;
    eject_busy := false;
    undefine eject_slot;
    undefine eject_word;
    r_lock := false;
    undefine r_id;
    r_word := 0;
    out_valid := false;
    undefine out_slot;
    undefine out_word;
    undefine out_tag;
    undefine out_id;
    undefine out_last;
    b_valid := false;
    undefine b_entry;
    phase := RUNNING;
    reset_used := false;
    for b: ReadT do
      undefine reads[b];
    endfor;
    read_count := 0;
    for b: WriteT do
      undefine writes[b];
    endfor;
    write_count := 0;
    parity := false;
  end;

  -- One clock cycle

  ruleset new_kind: KindT;
  new_id: IdT;
  new_length: 1..CHUNK_MAX;
  deliver: DeliverT;
  ready: boolean;
  reset_edge: boolean do
    rule "clock" (new_kind != NONE | (new_id = 0 & new_length = 1)) & (new_kind != READ | (read_count < READ_LIMIT & !split_busy & port_open())) & (new_kind != WRITE | (write_count < WRITE_LIMIT & !split_busy & port_open())) & (deliver = 0 | !eject_busy) & (deliver = 0 | deliver > SLOT_COUNT | slot[deliver - 1].busy) & (deliver = 0 | deliver > SLOT_COUNT | slot[deliver - 1].inflight) & (deliver <= SLOT_COUNT | entry[deliver - SLOT_COUNT - 1].busy) & (deliver <= SLOT_COUNT | entry[deliver - SLOT_COUNT - 1].answered < entry[deliver - SLOT_COUNT - 1].sent) & (!reset_edge | (phase = RUNNING & !reset_used) | phase = IN_RESET) ==>
    var
      pop_id: IdT;
      popped: boolean;
      push_id: IdT;
      pushed: boolean;
      pushed_slot: SlotT;
      old_head: SlotT;
      s: SlotT;
      e: EntryT;
      w: WordT;
      bank_busy: boolean;
      bank: WordT;
      read_slot: SlotT;
      read_id: IdT;
      can_read: boolean;
      out_free: boolean;
      b_free: boolean;
      wpop_id: IdT;
      wpopped: boolean;
      wpush_id: IdT;
      wpushed: boolean;
      wpushed_entry: EntryT;
      old_entry: EntryT;
      found: boolean;
    begin
      popped := false;
      pushed := false;
      wpopped := false;
      wpushed := false;
      bank_busy := false;
      undefine wpush_id;
      undefine wpushed_entry;
      undefine old_head;
      undefine old_entry;
      undefine pop_id;
      undefine push_id;
      undefine pushed_slot;
      undefine wpop_id;

      -- Send the R output beat
      out_free := !out_valid;
      if out_valid & (ready | discarding()) then
        if !discarding() then
          master_read(out_tag, out_word);
        endif;
        out_free := true;

        -- Free the slot after its last beat
        if out_word = WORD_COUNT - 1 then
          if rlist[out_id].empty | rlist[out_id].head != out_slot then
            error "slot leaving is not the head of its list";
          endif;
          popped := true;
          pop_id := out_id;
          if out_last then
            r_lock := false;
            undefine r_id;
          endif;
          r_word := 0;
        endif;
        out_valid := false;
        undefine out_slot;
        undefine out_word;
        undefine out_tag;
        undefine out_id;
        undefine out_last;
      endif;

      -- Send the B output
      b_free := !b_valid;
      if b_valid & (ready | discarding()) then
        e := b_entry;
        if !discarding() then
          master_write(entry[e].burst);
        endif;
        wpopped := true;
        wpop_id := entry[e].id;
        b_valid := false;
        undefine b_entry;
        b_free := true;
      endif;

      -- Write one ejected word into its bank
      if eject_busy then
        s := eject_slot;
        w := eject_word;
        if !slot[s].busy | !slot[s].inflight then
          error "ejected data for a slot that is not waiting";
        endif;
        ram[s][w].burst := slot[s].burst;
        ram[s][w].chunk := slot[s].chunk;
        slot[s].arrived[w] := true;
        bank_busy := true;
        bank := w;
        if w = WORD_COUNT - 1 then
          eject_busy := false;
          slot[s].inflight := false;
          undefine eject_slot;
          undefine eject_word;
        else
          eject_word := w + 1;
        endif;
      endif;

      -- Accept a response header
      if deliver > 0 & deliver <= SLOT_COUNT then
        eject_busy := true;
        eject_slot := deliver - 1;
        eject_word := 0;
      elsif deliver > SLOT_COUNT then
        e := deliver - SLOT_COUNT - 1;
        entry[e].answered := entry[e].answered + 1;
      endif;

      -- Read the next word of the head slot
      can_read := false;
      if out_free & r_word < WORD_COUNT then
        if r_lock then
          if !rlist[r_id].empty then
            read_slot := rlist[r_id].head;
            read_id := r_id;
            can_read := slot_ready(read_slot, r_word);
          endif;
        else
          found := false;
          for i: IdT do
            if !found & !rlist[i].empty & !(popped & pop_id = i) then
              if slot_ready(rlist[i].head, 0) & r_word = 0 then
                found := true;
                read_slot := rlist[i].head;
                read_id := i;
              endif;
            endif;
          endfor;
          can_read := found;
        endif;
      endif;
      if can_read & popped & pop_id = read_id & rlist[read_id].head = read_slot then
        can_read := false;
      endif;
      if can_read & bank_busy & bank = r_word then
        can_read := false;
      endif;
      if can_read then
        if !slot[read_slot].arrived[r_word] then
          error "slot read before its data arrived";
        endif;
        if isundefined(ram[read_slot][r_word].burst) then
          error "RAM word read before it was written";
        endif;
        if ram[read_slot][r_word].burst != slot[read_slot].burst | ram[read_slot][r_word].chunk != slot[read_slot].chunk then
          error "RAM word holds another chunk's data";
        endif;
        out_valid := true;
        out_slot := read_slot;
        out_word := r_word;
        out_tag := ram[read_slot][r_word];
        out_id := read_id;
        out_last := slot[read_slot].last;
        r_lock := true;
        r_id := read_id;
        r_word := r_word + 1;
      endif;

      -- Load a B response from the head of a write list
      if b_free & !b_valid then
        found := false;
        for i: IdT do
          if !found & !wlist[i].empty & !(wpopped & wpop_id = i) then
            e := wlist[i].head;
            if entry[e].closed & entry[e].answered = entry[e].sent then
              found := true;
              b_valid := true;
              b_entry := e;
            endif;
          endif;
        endfor;
      endif;

      -- Cut the open burst on a tile reset
      if reset_edge & phase = RUNNING then
        phase := IN_RESET;
        reset_used := true;
        drop_open_bursts();
        if split_busy then
          if split_kind = READ & split_next > 0 then
            for t: SlotT do
              if slot[t].busy then
                if slot[t].burst = split_read & slot[t].chunk = split_next - 1 then
                  slot[t].last := true;
                endif;
              endif;
            endfor;
          elsif split_kind = WRITE & split_next > 0 then
            entry[split_entry].closed := true;
          endif;
          split_busy := false;
          undefine split_kind;
          undefine split_id;
          undefine split_length;
          undefine split_next;
          undefine split_read;
          undefine split_write;
          undefine split_entry;
        endif;
      elsif reset_edge & phase = IN_RESET then
        phase := CLOSED;
      endif;

      -- Reserve and inject one chunk
      if split_busy & port_open() then
        if split_kind = READ & free_slot_count() > 0 then
          found := false;
          for t: SlotT do
            if !found & !slot[t].busy then
              found := true;
              s := t;
            endif;
          endfor;
          slot[s].busy := true;
          slot[s].id := split_id;
          slot[s].last := split_next = split_length - 1;
          slot[s].inflight := true;
          for k: WordT do
            slot[s].arrived[k] := false;
            undefine ram[s][k];
          endfor;
          slot[s].burst := split_read;
          slot[s].chunk := split_next;
          undefine slot[s].next;
          pushed := true;
          push_id := split_id;
          pushed_slot := s;
          split_next := split_next + 1;
        elsif split_kind = WRITE & (split_next > 0 | exists t: EntryT do
          !entry[t].busy
        endexists
        ) then
          if split_next = 0 then
            found := false;
            for t: EntryT do
              if !found & !entry[t].busy then
                found := true;
                split_entry := t;
              endif;
            endfor;
            e := split_entry;
            entry[e].busy := true;
            entry[e].id := split_id;
            entry[e].sent := 0;
            entry[e].answered := 0;
            entry[e].burst := split_write;
            undefine entry[e].next;
            wpushed := true;
            wpush_id := split_id;
            wpushed_entry := e;
          endif;
          e := split_entry;
          entry[e].sent := entry[e].sent + 1;
          entry[e].closed := split_next = split_length - 1;
          split_next := split_next + 1;
        endif;
        if split_next = split_length then
          split_busy := false;
          undefine split_kind;
          undefine split_id;
          undefine split_length;
          undefine split_next;
          undefine split_read;
          undefine split_write;
          undefine split_entry;
        endif;
      endif;

      -- Accept a new burst from the tile
      if new_kind != NONE then
        split_busy := true;
        split_kind := new_kind;
        split_id := new_id;
        split_length := new_length;
        split_next := 0;
        if new_kind = READ then
          split_read := read_count;
          reads[read_count].state := OPEN;
          reads[read_count].id := new_id;
          reads[read_count].length := new_length;
          reads[read_count].got := 0;
          read_count := read_count + 1;
        else
          split_write := write_count;
          writes[write_count].state := OPEN;
          writes[write_count].id := new_id;
          write_count := write_count + 1;
        endif;
      endif;

      -- Update the per-ID lists
      for i: IdT do
        if popped & pop_id = i then
          old_head := rlist[i].head;
        endif;
        update_read_list(i, popped & pop_id = i, pushed & push_id = i, pushed_slot);
        if popped & pop_id = i then
          undefine slot[old_head];
          slot[old_head].busy := false;
          for k: WordT do
            undefine ram[old_head][k];
          endfor;
        endif;
      endfor;
      for i: IdT do
        if wpopped & wpop_id = i then
          old_entry := wlist[i].head;
        endif;
        update_write_list(i, wpopped & wpop_id = i, wpushed & wpush_id = i, wpushed_entry);
        if wpopped & wpop_id = i then
          undefine entry[old_entry];
          entry[old_entry].busy := false;
        endif;
      endfor;

      -- Drop the lock of a cut burst
      if CUT_UNLOCK & discarding() & r_lock & !out_valid then
        if rlist[r_id].empty then
          r_lock := false;
          undefine r_id;
          r_word := 0;
        endif;
      endif;

      -- Reopen the ports once the lists are empty
      if phase = CLOSED & lists_empty() & !out_valid & !b_valid & !eject_busy then
        phase := RUNNING;
        r_word := 0;
      endif;
    end;
  endruleset;

  -- Stutter once every burst is done, so that any other state in which no
  -- input changes anything is reported as a deadlock.
  rule "finished" all_done() ==> begin
    parity := !parity;
  end;

  -- Invariants

  invariant "a busy slot is in exactly one list" forall i: IdT do
    list_length(i) = busy_slots_of(i) endforall;

    invariant "the output beat belongs to the slot it came from" out_valid -> (slot[out_slot].busy & slot[out_slot].burst = out_tag.burst & slot[out_slot].chunk = out_tag.chunk);

    invariant "ejection targets a waiting slot" eject_busy -> (slot[eject_slot].busy & slot[eject_slot].inflight);

    invariant "arrived words are written" forall s: SlotT do
      forall w: WordT do
        (slot[s].busy & slot[s].arrived[w]) -> !isundefined(ram[s][w].burst) endforall endforall;

        invariant "a free slot holds no reference" forall s: SlotT do
          !slot[s].busy -> (!(out_valid & out_slot = s) & !(eject_busy & eject_slot = s) & forall i: IdT do
            rlist[i].empty | (rlist[i].head != s & rlist[i].tail != s) endforall) endforall;
