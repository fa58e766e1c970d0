package apf_l2_pkg;
  import apf_pkg::*;
  import apf_tb_pkg::*;

  typedef logic [LineW-1:0] line_t;

  // One prefetch taken at the issue port, from acceptance to its fill done.
  class apf_l2_prefetch;
    int               id;
    line_t            line;
    engine_e          source;
    fill_e            fill;
    int               generation;  // block resets seen before it was taken
    longint           done_cycle;
  endclass

  class apf_l2_mshr;
    line_t            line;
    bit               prefetch;
    bit               merged;  // a demand merged into this prefetch
    apf_l2_prefetch   request;
    longint           done_cycle;
    int               waiters[$];  // core tags waiting for the data
  endclass

  class apf_l2_event;
    feedback_t        payload;
    apf_l2_prefetch   request;  // set for a genuine fill done
    bit               injected;
    bit               duplicate;
  endclass

  class apf_l2_model;

    // GEOMETRY
    localparam int Ways = 16;
    localparam int Sets = 2048;
    localparam int SetBits = 11;

    // KNOBS
    int   hit_latency = 4;
    int   memory_latency = 60;
    int   demand_mshrs = 32;
    int   prefetch_mshrs = 32;
    int   queue_depth = 8;  // prefetch queue behind the issue port
    int   ready_mode = 0;  // 0 ready, 1 random low cycles, 2 long stretches low
    int   ready_low_per_mille = 300;
    int   ready_high_min = 50;
    int   ready_high_max = 300;
    int   ready_low_min = 100;
    int   ready_low_max = 600;
    bit   force_ready_low = 0;  // hold ready low, for example to flush with nothing held
    bit   discard_stale = 0;  // drop fill dones of prefetches taken before a block reset
    line_t slow_first = '1;  // lines in [slow_first, slow_last] use slow_latency
    line_t slow_last = '0;
    int   slow_latency = 0;
    int   spurious_per_mille = 0;  // fault injection, per cycle
    int   duplicate_per_mille = 0;  // fault injection, per genuine fill done

    // STATISTICS
    longint demand_accesses;
    longint demand_hits;
    longint demand_misses;  // accesses shown as misses on the training port
    longint demand_merges;  // those that joined a demand MSHR
    longint first_uses;
    longint late_merges;
    longint evicted_unused;
    longint prefetches_accepted;
    longint slow_accepted;
    longint slow_started;  // slow prefetches sent to memory
    longint prefetches_l2;
    longint prefetches_filled;
    longint prefetches_dropped;
    longint fill_dones_sent;
    longint fill_dones_discarded;
    longint injected_spurious;
    longint injected_duplicates;
    int     max_held;
    longint source_taken[NumEngines];  // per engine, L2 and LLC fills
    longint source_taken_l2[NumEngines];
    longint source_first_uses[NumEngines];
    longint source_late_merges[NumEngines];

    // TAG ARRAY
    line_t  tag_line[Sets*Ways];
    bit     tag_valid[Sets*Ways];
    bit     tag_mark[Sets*Ways];
    engine_e tag_source[Sets*Ways];
    int     tag_request[Sets*Ways];  // prefetch id behind a mark
    longint tag_touch[Sets*Ways];

    // STATE
    apf_rng           rng;
    longint           now;
    int               generation;
    int               next_id;
    apf_l2_prefetch   queue[$];
    apf_l2_mshr       mshrs[line_t];
    int               prefetch_mshrs_used;
    int               demand_mshrs_used;
    apf_l2_prefetch   llc_pending[$];
    apf_l2_event      events[$];
    apf_l2_event      driven;  // event on the port this cycle
    int               held[line_t];  // prefetches taken whose fill done has not reached the port
    int               held_total;
    int               stale_pending;
    bit               event_used[int];  // prefetches that already had their usage event
    bit               fill_done_seen[int];
    longint           duplicate_cycle[$];
    line_t            duplicate_line[$];
    engine_e          duplicate_source[$];
    int               hit_return_tag[$];
    longint           hit_return_cycle[$];
    int               ready_tags[$];
    bit               stall_low;
    int               stall_left;
    string            error;

    // PORT OUTPUTS FOR THE NEXT CYCLE
    train_lane_t [NumLanes-1:0] train_next;
    feedback_t                  feedback_next;
    logic                       ready_next;

    function new(apf_rng rng);
      this.rng = rng;
      foreach (tag_valid[i]) begin
        tag_valid[i] = 0;
        tag_mark[i] = 0;
        tag_touch[i] = 0;
      end
      train_next = '0;
      feedback_next = '0;
      ready_next = 1;
    endfunction

    function void fail(string message);
      if (error == "") error = $sformatf("L2 model, cycle %0d: %s", now, message);
    endfunction

    function bit is_slow(line_t line);
      return line >= slow_first && line <= slow_last;
    endfunction

    function int latency_of(line_t line);
      return is_slow(line) ? slow_latency : memory_latency;
    endfunction

    function bit is_held(line_t line);
      return held.exists(line) && held[line] > 0;
    endfunction

    function int held_slow();
      int count = 0;
      foreach (held[line]) if (is_slow(line)) count += held[line];
      return count;
    endfunction

    function bit demand_mshr_free();
      return demand_mshrs_used < demand_mshrs;
    endfunction

    function bit idle();
      return queue.size() == 0 && mshrs.size() == 0 && llc_pending.size() == 0 &&
             events.size() == 0 && driven == null && held_total == 0 &&
             duplicate_line.size() == 0 && hit_return_tag.size() == 0;
    endfunction

    // TAG ARRAY ACCESS
    function int lookup(line_t line);
      int base = int'(line[SetBits-1:0]) * Ways;
      for (int way = 0; way < Ways; way++)
        if (tag_valid[base+way] && tag_line[base+way] == line) return base + way;
      return -1;
    endfunction

    function int victim_of(line_t line);
      int base = int'(line[SetBits-1:0]) * Ways;
      int oldest = base;
      for (int way = 0; way < Ways; way++) begin
        if (!tag_valid[base+way]) return base + way;
        if (tag_touch[base+way] < tag_touch[oldest]) oldest = base + way;
      end
      return oldest;
    endfunction

    function void push_event(fb_kind_e kind, line_t line, engine_e source, bit victim_valid,
                             line_t victim_line, apf_l2_prefetch request);
      apf_l2_event item = new;
      item.payload = '{valid: 1'b1, kind: kind, line: line, source: source,
                       victim_valid: victim_valid, victim_line: victim_valid ? victim_line : '0};
      item.request = request;
      events.push_back(item);
    endfunction

    function void usage_event(fb_kind_e kind, line_t line, engine_e source, int request_id);
      if (request_id >= 0) begin
        if (event_used.exists(request_id)) fail($sformatf("second usage event for line %h", line));
        event_used[request_id] = 1;
      end
      push_event(kind, line, source, 0, '0, null);
    endfunction

    // Installs a line and returns the slot; reports the eviction of a line still marked.
    function int install(line_t line, output bit victim_valid, output line_t victim_line);
      int slot = victim_of(line);
      victim_valid = tag_valid[slot];
      victim_line = tag_line[slot];
      if (tag_valid[slot] && tag_mark[slot]) begin
        evicted_unused++;
        usage_event(FbEvictUnused, tag_line[slot], tag_source[slot], tag_request[slot]);
      end
      tag_valid[slot] = 1;
      tag_line[slot] = line;
      tag_mark[slot] = 0;
      tag_request[slot] = -1;
      tag_touch[slot] = now;
      return slot;
    endfunction

    // Empties the tag array, as the traffic of other cores would, and reports every line still
    // marked as evicted unused. Only an L2 with no miss open may be emptied.
    function void evict_all();
      if (mshrs.size() != 0) fail("lines evicted while a miss is open");
      foreach (tag_valid[slot]) begin
        if (tag_valid[slot] && tag_mark[slot]) begin
          evicted_unused++;
          usage_event(FbEvictUnused, tag_line[slot], tag_source[slot], tag_request[slot]);
        end
        tag_valid[slot] = 0;
        tag_mark[slot] = 0;
        tag_request[slot] = -1;
      end
    endfunction

    function void finish_request(apf_l2_prefetch request);
      if (fill_done_seen.exists(request.id)) fail($sformatf("second fill done for line %h", request.line));
      fill_done_seen[request.id] = 1;
    endfunction

    // BLOCK RESET
    // Called in every cycle that ends with rst_ni low. Everything held so far becomes stale.
    function void block_reset();
      generation++;
      stale_pending = held_total;
    endfunction

    // DEMAND ACCESS FROM THE CORE
    // Returns 1 when the access has to wait for memory. A tag below zero wants no data back.
    function bit demand(logic [PcW-1:0] pc, logic [PaW-1:0] addr, bit large_page, int tag,
                        int lane);
      line_t line = addr[PaW-1:LineOffW];
      int slot = lookup(line);
      access_e kind;
      bit waits;

      demand_accesses++;
      if (slot >= 0) begin
        tag_touch[slot] = now;
        kind = AccHit;
        if (tag_mark[slot]) begin
          kind = AccPfHit;
          tag_mark[slot] = 0;
          first_uses++;
          source_first_uses[tag_source[slot]]++;
          usage_event(FbFirstUse, line, tag_source[slot], tag_request[slot]);
        end else begin
          demand_hits++;
        end
        if (tag >= 0) begin
          hit_return_tag.push_back(tag);
          hit_return_cycle.push_back(now + hit_latency);
        end
        waits = 0;
      end else if (mshrs.exists(line)) begin
        apf_l2_mshr entry = mshrs[line];
        kind = AccMiss;
        if (entry.prefetch) begin
          kind = AccPfHit;
          if (!entry.merged) begin
            entry.merged = 1;
            late_merges++;
            source_late_merges[entry.request.source]++;
            usage_event(FbLateMerge, line, entry.request.source, entry.request.id);
          end
        end else begin
          demand_misses++;
          demand_merges++;
        end
        if (tag >= 0) entry.waiters.push_back(tag);
        waits = 1;
      end else begin
        apf_l2_mshr entry = new;
        kind = AccMiss;
        demand_misses++;
        if (demand_mshrs_used >= demand_mshrs) fail("demand MSHRs exhausted");
        demand_mshrs_used++;
        entry.line = line;
        entry.prefetch = 0;
        entry.done_cycle = now + latency_of(line);
        if (tag >= 0) entry.waiters.push_back(tag);
        mshrs[line] = entry;
        waits = 1;
      end

      if (lane < 0 || lane >= NumLanes || train_next[lane].valid) fail("training lane reused");
      train_next[lane] = '{valid: 1'b1, pc: pc, addr: addr, kind: kind, large_page: large_page};
      return waits;
    endfunction

    // CYCLE, FIRST HALF
    // Takes the port events of the cycle that ends now, then retires finished work.
    function void tick_begin(bit handshake, issue_req_t request);
      line_t finished[$];
      now++;
      train_next = '0;

      // release the event the block has just seen
      if (driven != null) begin
        if (driven.request != null) release_request(driven.request, 0);
        driven = null;
      end

      // take a request
      if (handshake) begin
        apf_l2_prefetch item = new;
        if (!ready_next) fail("request taken while ready was low");
        item.id = next_id++;
        item.line = request.line;
        item.source = request.source;
        item.fill = request.fill;
        item.generation = generation;
        queue.push_back(item);
        prefetches_accepted++;
        source_taken[request.source]++;
        if (request.fill == FillL2) source_taken_l2[request.source]++;
        if (is_slow(request.line)) slow_accepted++;
        if (!held.exists(request.line)) held[request.line] = 0;
        held[request.line]++;
        held_total++;
        if (held_total - stale_pending > max_held) max_held = held_total - stale_pending;
      end

      // finished memory reads
      foreach (mshrs[line]) if (mshrs[line].done_cycle <= now) finished.push_back(line);
      foreach (finished[i]) complete_mshr(mshrs[finished[i]]);

      for (int i = 0; i < llc_pending.size(); i++) begin
        if (llc_pending[i].done_cycle <= now) begin
          push_event(FbFillDone, llc_pending[i].line, llc_pending[i].source, 0, '0, llc_pending[i]);
          llc_pending.delete(i);
          i--;
        end
      end

      // prefetch queue head
      if (queue.size() > 0) serve_queue_head();

      // hit data
      while (hit_return_cycle.size() > 0 && hit_return_cycle[0] <= now) begin
        ready_tags.push_back(hit_return_tag.pop_front());
        void'(hit_return_cycle.pop_front());
      end
    endfunction

    function void complete_mshr(apf_l2_mshr entry);
      bit victim_valid;
      line_t victim_line;
      int slot = install(entry.line, victim_valid, victim_line);
      if (entry.prefetch) begin
        prefetches_filled++;
        prefetch_mshrs_used--;
        if (!entry.merged) begin
          tag_mark[slot] = 1;
          tag_source[slot] = entry.request.source;
          tag_request[slot] = entry.request.id;
        end
        push_event(FbFillDone, entry.line, entry.request.source, victim_valid, victim_line,
                   entry.request);
      end else begin
        demand_mshrs_used--;
      end
      foreach (entry.waiters[i]) ready_tags.push_back(entry.waiters[i]);
      mshrs.delete(entry.line);
    endfunction

    function void serve_queue_head();
      apf_l2_prefetch head = queue[0];
      if (head.fill == FillLlc) begin
        if (is_slow(head.line)) slow_started++;
        head.done_cycle = now + latency_of(head.line);
        llc_pending.push_back(head);
        void'(queue.pop_front());
      end else if (lookup(head.line) >= 0 || mshrs.exists(head.line)) begin
        prefetches_dropped++;
        push_event(FbFillDone, head.line, head.source, 0, '0, head);
        void'(queue.pop_front());
      end else if (prefetch_mshrs_used < prefetch_mshrs) begin
        apf_l2_mshr entry = new;
        entry.line = head.line;
        entry.prefetch = 1;
        entry.request = head;
        entry.done_cycle = now + latency_of(head.line);
        if (is_slow(head.line)) slow_started++;
        mshrs[head.line] = entry;
        prefetch_mshrs_used++;
        prefetches_l2++;
        void'(queue.pop_front());
      end
    endfunction

    function void release_request(apf_l2_prefetch request, bit discarded);
      finish_request(request);
      if (discarded) fill_dones_discarded++;
      else fill_dones_sent++;
      held[request.line]--;
      if (held[request.line] == 0) held.delete(request.line);
      held_total--;
      if (request.generation < generation) stale_pending--;
    endfunction

    // CYCLE, SECOND HALF
    // Chooses the event and the ready level of the next cycle.
    function void tick_end();
      apf_l2_event item;

      // fault injection
      if (spurious_per_mille > 0 && rng.chance(spurious_per_mille)) begin
        apf_l2_event fake = new;
        line_t line = {4'hE, LineW'(rng.next()) >> 4};
        if (!is_held(line)) begin
          fake.payload = '{valid: 1'b1, kind: FbFillDone, line: line,
                           source: engine_e'(rng.range(0, 3)), victim_valid: 1'b0,
                           victim_line: '0};
          fake.injected = 1;
          events.push_back(fake);
        end
      end
      while (duplicate_cycle.size() > 0 && duplicate_cycle[0] <= now) begin
        line_t line = duplicate_line.pop_front();
        engine_e source = duplicate_source.pop_front();
        void'(duplicate_cycle.pop_front());
        if (!is_held(line)) begin
          apf_l2_event copy = new;
          copy.payload = '{valid: 1'b1, kind: FbFillDone, line: line, source: source,
                           victim_valid: 1'b0, victim_line: '0};
          copy.injected = 1;
          copy.duplicate = 1;
          events.push_back(copy);
        end
      end

      // next event, skipping discarded stale fill dones
      feedback_next = '0;
      while (events.size() > 0) begin
        item = events.pop_front();
        if (discard_stale && item.request != null && item.request.generation < generation) begin
          release_request(item.request, 1);
          continue;
        end
        // An injected fill done must never free a line that the L2 holds again.
        if (item.injected) begin
          if (is_held(item.payload.line)) continue;
          if (item.duplicate) injected_duplicates++;
          else injected_spurious++;
        end
        feedback_next = item.payload;
        driven = item;
        if (item.request != null && duplicate_per_mille > 0 && rng.chance(duplicate_per_mille)) begin
          duplicate_cycle.push_back(now + rng.range(2, 40));
          duplicate_line.push_back(item.payload.line);
          duplicate_source.push_back(item.payload.source);
        end
        break;
      end

      // ready for the next cycle
      case (ready_mode)
        1: stall_low = rng.chance(ready_low_per_mille);
        2: begin
          if (stall_left <= 0) begin
            stall_low = !stall_low;
            stall_left = stall_low ? rng.range(ready_low_min, ready_low_max) :
                                     rng.range(ready_high_min, ready_high_max);
          end
          stall_left--;
        end
        default: stall_low = 0;
      endcase
      ready_next = stale_pending == 0 && queue.size() < queue_depth && !stall_low &&
                   !force_ready_low;
      if (held_total - stale_pending > DefaultCfg.InflightEntries)
        fail($sformatf("%0d prefetches held, more than %0d", held_total - stale_pending,
                       DefaultCfg.InflightEntries));
    endfunction

    // Tags of core loads whose data arrives now.
    function void take_returns(ref int tags[$]);
      tags = ready_tags;
      ready_tags.delete();
    endfunction

    // CONTRACT AT THE END
    function string final_check();
      if (error != "") return error;
      if (!idle()) return "L2 model not idle at the end";
      if (prefetches_accepted != fill_dones_sent + fill_dones_discarded)
        return $sformatf("%0d prefetches taken, %0d fill dones sent and %0d discarded",
                         prefetches_accepted, fill_dones_sent, fill_dones_discarded);
      if (fill_done_seen.size() != prefetches_accepted)
        return "a prefetch finished without its fill done";
      return "";
    endfunction

    function void report();
      $display("L2: demand %0d, hits %0d, misses %0d (of them secondary %0d), first uses %0d, late merges %0d",
               demand_accesses, demand_hits, demand_misses, demand_merges, first_uses, late_merges);
      $display("L2: prefetches taken %0d, to L2 %0d, filled %0d, dropped %0d, evicted unused %0d",
               prefetches_accepted, prefetches_l2, prefetches_filled, prefetches_dropped,
               evicted_unused);
      $display("L2: fill dones sent %0d, discarded %0d, injected spurious %0d, duplicates %0d, most held %0d",
               fill_dones_sent, fill_dones_discarded, injected_spurious, injected_duplicates,
               max_held);
      if (prefetches_accepted > 0)
        $display("L2: accuracy %0.3f, timeliness %0.3f", real'(first_uses + late_merges) /
                 real'(prefetches_accepted), first_uses + late_merges > 0 ?
                 real'(first_uses) / real'(first_uses + late_merges) : 0.0);
    endfunction

  endclass

endpackage
