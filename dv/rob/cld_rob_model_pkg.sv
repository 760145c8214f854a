// Reorder buffer reference model

package cld_rob_model_pkg;
  import cld_pkg::*;

  localparam int unsigned IdCount = 1 << TileIdWidth;

  typedef logic [WordBytes*8-1:0] word_t;

  // One R entry as the tile side must see it
  typedef struct {
    logic [TileIdWidth-1:0] id;
    word_t data;
    logic second;
    logic [1:0] half;
    logic [1:0][1:0] resp;
    logic [1:0] last;
  } entry_t;

  // Read chunk geometry as reserved
  typedef struct {
    int id;
    int offset;
    int size;
    int beats;
    bit first;
    bit last;
    bit local_answer;
    logic [1:0] local_resp;
  } read_chunk_t;

  // Write chunk as reserved
  typedef struct {
    int id;
    bit first;
    bit last;
    bit local_answer;
    logic [1:0] local_resp;
  } write_chunk_t;

  class read_record;
    read_chunk_t chunk;
    int slot;
    int serial;
    bit answered;
    word_t data[WordsPerBlock];
    logic [1:0] rresp[WordsPerBlock];
    entry_t expected[$];
    int entry_word[$];
    int sent;
  endclass

  class write_record;
    int id;
    int entry;
    int serial;
    bit closed;
    int chunks;
    int answered;
    logic [1:0] merged;
  endclass

  // Beat address inside the block
  function automatic int beat_offset(int offset, int size, int beat);
    int step;
    step = 1 << size;
    if (beat == 0) return offset;
    return (offset / step) * step + beat * step;
  endfunction

  function automatic int first_word(read_chunk_t c);
    return beat_offset(c.offset, c.size, 0) / WordBytes;
  endfunction

  function automatic int last_word(read_chunk_t c);
    return beat_offset(c.offset, c.size, c.beats - 1) / WordBytes;
  endfunction

  function automatic logic [1:0] severity_max(logic [1:0] a, logic [1:0] b);
    logic [1:0] na;
    logic [1:0] nb;
    na = (a == RespExOkay) ? RespOkay : a;
    nb = (b == RespExOkay) ? RespOkay : b;
    if (na == RespDecErr || nb == RespDecErr) return RespDecErr;
    if (na == RespSlvErr || nb == RespSlvErr) return RespSlvErr;
    return RespOkay;
  endfunction

  class rob_model;
    int slots;
    int entries;
    read_record read_queue[IdCount][$];
    write_record write_queue[IdCount][$];
    read_record slot_owner[int];
    write_record entry_owner[int];
    int retired_slot[int];
    int retired_entry[int];
    write_record open_write;
    int serial;
    int errors;
    int r_checked;
    int b_checked;
    bit in_burst;
    int burst_id;
    string name;

    function new(int slot_count, int entry_count, string test_name);
      slots = slot_count;
      entries = entry_count;
      name = test_name;
      clear();
      errors = 0;
      r_checked = 0;
      b_checked = 0;
    endfunction

    function void clear();
      foreach (read_queue[i]) read_queue[i].delete();
      foreach (write_queue[i]) write_queue[i].delete();
      slot_owner.delete();
      entry_owner.delete();
      retired_slot.delete();
      retired_entry.delete();
      open_write = null;
      in_burst   = 0;
      burst_id   = 0;
    endfunction

    function void fail(string text);
      errors++;
      $display("ERROR %s: %s", name, text);
    endfunction

    function int live_slots();
      return slot_owner.num();
    endfunction

    function int live_entries();
      return entry_owner.num();
    endfunction

    function bit empty();
      foreach (read_queue[i]) if (read_queue[i].size() != 0) return 0;
      foreach (write_queue[i]) if (write_queue[i].size() != 0) return 0;
      return 1;
    endfunction

    // Build the R entries of a chunk once its answer is known
    function void build_entries(read_record r);
      int beat;
      int word;
      int next_word;
      entry_t e;
      r.expected.delete();
      r.entry_word.delete();
      beat = 0;
      while (beat < r.chunk.beats) begin
        e = '{default: '0};
        e.id = r.chunk.id[TileIdWidth-1:0];
        word = beat_offset(r.chunk.offset, r.chunk.size, beat) / WordBytes;
        e.data = r.chunk.local_answer ? '0 : r.data[word];
        e.half[0] = 1'((beat_offset(r.chunk.offset, r.chunk.size, beat) >> 4) & 1);
        e.resp[0] = r.chunk.local_answer ? r.chunk.local_resp : r.rresp[word];
        if (e.resp[0] == RespExOkay) e.resp[0] = RespOkay;
        e.last[0] = r.chunk.last && (beat == r.chunk.beats - 1);
        if (beat + 1 < r.chunk.beats) begin
          next_word = beat_offset(r.chunk.offset, r.chunk.size, beat + 1) / WordBytes;
          if (next_word == word) begin
            e.second  = 1;
            e.half[1] = 1'((beat_offset(r.chunk.offset, r.chunk.size, beat + 1) >> 4) & 1);
            e.resp[1] = e.resp[0];
            e.last[1] = r.chunk.last && (beat + 1 == r.chunk.beats - 1);
            beat++;
          end
        end
        r.expected.push_back(e);
        r.entry_word.push_back(word);
        beat++;
      end
    endfunction

    // Reservation of a read chunk
    function void reserve_read(read_chunk_t c, int slot);
      read_record r;
      // Take a slot only once its last R entry has left
      if (slot_owner.exists(slot))
        fail($sformatf(
             "slot %0d handed out while chunk %0d still has %0d R entries to send",
             slot,
             slot_owner[slot].serial,
             slot_owner[slot].answered ?
                 slot_owner[slot].expected.size() - slot_owner[slot].sent : -1
             ));
      if (retired_slot.exists(slot))
        fail($sformatf("slot %0d handed out before its retired answer arrived", slot));
      if (live_slots() >= slots) fail("read reserved with every slot in use");
      r = new();
      r.chunk = c;
      r.slot = slot;
      r.serial = serial++;
      r.sent = 0;
      r.answered = c.local_answer;
      if (c.local_answer) build_entries(r);
      read_queue[c.id].push_back(r);
      slot_owner[slot] = r;
    endfunction

    // Reservation of a write chunk
    function void reserve_write(write_chunk_t c, int entry);
      write_record w;
      if (c.first) begin
        // Take an entry only once its B has left
        if (entry_owner.exists(entry))
          fail(
              $sformatf(
              "entry %0d handed out while burst %0d still uses it", entry, entry_owner[entry].serial
              ));
        if (retired_entry.exists(entry))
          fail($sformatf("entry %0d handed out before its retired answers arrived", entry));
        if (live_entries() >= entries) fail("write reserved with every entry in use");
        w = new();
        w.id = c.id;
        w.entry = entry;
        w.serial = serial++;
        w.chunks = 0;
        w.answered = 0;
        w.merged = RespOkay;
        w.closed = 0;
        write_queue[c.id].push_back(w);
        entry_owner[entry] = w;
        open_write = w;
      end else begin
        w = open_write;
        if (w == null) begin
          fail("write chunk reserved with no open entry");
          return;
        end
        if (w.entry != entry)
          fail($sformatf("open entry is %0d, reservation got %0d", w.entry, entry));
      end
      w.chunks++;
      if (c.local_answer) begin
        w.answered++;
        w.merged = severity_max(w.merged, c.local_resp);
      end
      if (c.last) begin
        w.closed   = 1;
        open_write = null;
      end
    endfunction

    function void cut_write();
      if (open_write != null) open_write.closed = 1;
      open_write = null;
    endfunction

    // Answers from the network
    function void answer_read(int slot, word_t data[WordsPerBlock],
                              logic [1:0] rresp[WordsPerBlock]);
      read_record r;
      if (retired_slot.exists(slot)) begin
        retired_slot.delete(slot);
        return;
      end
      if (!slot_owner.exists(slot)) begin
        fail($sformatf("read answer for free slot %0d", slot));
        return;
      end
      r = slot_owner[slot];
      r.data = data;
      r.rresp = rresp;
      r.answered = 1;
      build_entries(r);
    endfunction

    function void answer_write(int entry, logic [1:0] bresp);
      write_record w;
      if (retired_entry.exists(entry)) begin
        retired_entry[entry]--;
        if (retired_entry[entry] == 0) retired_entry.delete(entry);
        return;
      end
      if (!entry_owner.exists(entry)) begin
        fail($sformatf("write answer for free entry %0d", entry));
        return;
      end
      w = entry_owner[entry];
      w.answered++;
      w.merged = severity_max(w.merged, bresp);
    endfunction

    // Check one R entry leaving the unit
    function void check_r(cld_rpack_t got);
      read_record r;
      entry_t e;
      int id;
      id = int'(got.id);
      r_checked++;
      if (in_burst && id != burst_id) begin
        fail($sformatf("R entry of ID %0d inside an open burst of ID %0d", id, burst_id));
      end
      if (read_queue[id].size() == 0) begin
        fail($sformatf("R entry for ID %0d with nothing outstanding", id));
        return;
      end
      r = read_queue[id][0];
      if (!r.answered) begin
        fail($sformatf("R entry for ID %0d before chunk %0d was answered", id, r.serial));
        return;
      end
      e = r.expected[r.sent];
      if (got.data !== e.data || got.second !== e.second || got.half !== e.half ||
          got.resp !== e.resp || got.last !== e.last) begin
        fail($sformatf(
             "R entry %0d of chunk %0d (ID %0d): got second %0b half %b resp %h last %b data %h, expected second %0b half %b resp %h last %b data %h",
             r.sent,
             r.serial,
             id,
             got.second,
             got.half,
             got.resp,
             got.last,
             got.data[63:0],
             e.second,
             e.half,
             e.resp,
             e.last,
             e.data[63:0]
             ));
      end
      r.sent++;
      in_burst = !(e.last[0] || e.last[1]);
      burst_id = id;
      if (r.sent == r.expected.size()) begin
        void'(read_queue[id].pop_front());
        if (slot_owner.exists(r.slot) && slot_owner[r.slot] == r) slot_owner.delete(r.slot);
      end
    endfunction

    // Check one B response leaving the unit
    function void check_b(cld_tile_b_t got);
      write_record w;
      int id;
      id = int'(got.id);
      b_checked++;
      if (write_queue[id].size() == 0) begin
        fail($sformatf("B for ID %0d with nothing outstanding", id));
        return;
      end
      w = write_queue[id][0];
      if (!w.closed || w.answered != w.chunks) begin
        fail($sformatf(
             "B for ID %0d before burst %0d was complete (%0d of %0d answered)",
             id,
             w.serial,
             w.answered,
             w.chunks
             ));
      end
      if (got.resp !== w.merged)
        fail($sformatf(
             "B for ID %0d burst %0d: got resp %0d, expected %0d", id, w.serial, got.resp, w.merged
             ));
      void'(write_queue[id].pop_front());
      if (entry_owner.exists(w.entry) && entry_owner[w.entry] == w) entry_owner.delete(w.entry);
    endfunction

    // Retire everything without output, keeping the answers still owed
    function void flush();
      int pending_slot [int];
      int pending_entry[int];
      foreach (slot_owner[s]) if (!slot_owner[s].answered) pending_slot[s] = 1;
      foreach (entry_owner[e])
      if (entry_owner[e].answered < entry_owner[e].chunks)
        pending_entry[e] = entry_owner[e].chunks - entry_owner[e].answered;
      clear();
      retired_slot  = pending_slot;
      retired_entry = pending_entry;
    endfunction
  endclass

endpackage
