package apf_core_pkg;
  import apf_pkg::*;
  import apf_tb_pkg::*;
  import apf_l2_pkg::*;

  import "DPI-C" function int apf_trace_open(input string path);
  import "DPI-C" function void apf_trace_close(input int handle);
  import "DPI-C" function longint apf_trace_line_number(input int handle);
  import "DPI-C" function int apf_trace_next(input int handle, output int kind, output int count,
                                             output longint unsigned pc,
                                             output longint unsigned vaddr, output int dep);

  typedef enum int {
    DirectAccess,
    DirectGap,  // end the cycle, then leave count cycles empty
    DirectLane1  // leave lane 0 empty in this cycle
  } direct_op_e;

  class apf_direct_item;
    direct_op_e        op;
    logic [PcW-1:0]    pc;
    logic [PaW-1:0]    addr;
    bit                large_page;
    int                count;
  endclass

  class apf_core_model;

    // KNOBS
    int      width = 2;  // instructions a cycle
    int      window = 128;  // instructions between the oldest and the newest
    int      max_misses = 16;
    bit      large_page;  // trace mode translation
    longint unsigned frame_seed = 64'h5DEE_CE66_D1CE_4E5B;

    // STATISTICS
    longint  instructions;
    longint  loads;
    longint  cycles_busy;

    // STATE
    localparam int Ring = 1024;
    apf_l2_model    l2;
    apf_direct_item direct[$];
    bit             hold;  // present nothing while set
    int             trace = -1;
    string          trace_path;
    bit             trace_done = 1;
    bit             have_record;
    int             record_kind;
    int             record_count;
    longint unsigned record_pc;
    longint unsigned record_vaddr;
    int             record_dep;
    int             window_seq[$];  // load sequence, or -1 for a run of other instructions
    int             window_run[$];
    int             window_count;
    bit             load_done[Ring];
    bit             load_missed[Ring];
    int             load_seq;
    int             misses;
    string          error;

    function new(apf_l2_model l2);
      this.l2 = l2;
    endfunction

    // TRANSLATION
    // 4 KiB pages land on frames scattered by a fixed permutation of the low 28 page bits.
    function logic [PaW-1:0] translate(longint unsigned vaddr);
      logic [27:0] page;
      logic [27:0] frame;
      if (large_page) return vaddr[PaW-1:0];
      page = vaddr[39:12];
      frame = page * 28'h9E3_779B;
      frame = frame ^ (frame >> 11) ^ 28'(frame_seed);
      frame = frame * 28'h6A0_9E67;
      frame = frame ^ (frame >> 13);
      return {vaddr[PaW-1:40], frame, vaddr[11:0]};
    endfunction

    // TRACE MODE
    function string start_trace(string path, bit large_page);
      trace = apf_trace_open(path);
      if (trace < 0) return $sformatf("cannot open trace %s", path);
      this.large_page = large_page;
      trace_path = path;
      trace_done = 0;
      have_record = 0;
      return "";
    endfunction

    function bit idle();
      return trace_done && window_count == 0 && direct.size() == 0 && misses == 0;
    endfunction

    function bit fetch_record();
      int kind, count, dep;
      longint unsigned pc, vaddr;
      int status = apf_trace_next(trace, kind, count, pc, vaddr, dep);
      if (status < 0) begin
        error = $sformatf("%s line %0d does not parse", trace_path, apf_trace_line_number(trace));
        trace_done = 1;
        return 0;
      end
      if (status == 0) begin
        apf_trace_close(trace);
        trace = -1;
        trace_done = 1;
        return 0;
      end
      record_kind = kind;
      record_count = count;
      record_pc = pc;
      record_vaddr = vaddr;
      record_dep = dep;
      have_record = 1;
      return 1;
    endfunction

    // CYCLE
    function void tick();
      int tags[$];
      l2.take_returns(tags);
      foreach (tags[i]) begin
        int slot = tags[i] % Ring;
        load_done[slot] = 1;
        if (load_missed[slot]) begin
          load_missed[slot] = 0;
          misses--;
        end
      end
      if (direct.size() > 0) begin
        if (!hold) present_direct();
      end else begin
        retire();
        if (!trace_done && !hold) dispatch();
      end
      if (window_count > 0 || direct.size() > 0) cycles_busy++;
    endfunction

    function void retire();
      int slots = width;
      while (slots > 0 && window_seq.size() > 0) begin
        if (window_seq[0] < 0) begin
          int take = window_run[0] < slots ? window_run[0] : slots;
          window_run[0] -= take;
          slots -= take;
          window_count -= take;
          if (window_run[0] == 0) begin
            void'(window_seq.pop_front());
            void'(window_run.pop_front());
          end
        end else begin
          if (!load_done[window_seq[0] % Ring]) break;
          void'(window_seq.pop_front());
          void'(window_run.pop_front());
          window_count--;
          slots--;
        end
      end
    endfunction

    function void dispatch();
      int slots = width;
      int lane = 0;
      while (slots > 0) begin
        if (!have_record && !fetch_record()) break;
        if (window_count >= window) break;

        if (record_kind == 0) begin
          int take = record_count;
          if (take > slots) take = slots;
          if (take > window - window_count) take = window - window_count;
          if (window_seq.size() > 0 && window_seq[$] < 0) begin
            window_run[$] += take;
          end else begin
            window_seq.push_back(-1);
            window_run.push_back(take);
          end
          window_count += take;
          instructions += take;
          slots -= take;
          record_count -= take;
          if (record_count == 0) have_record = 0;
        end else begin
          int slot = load_seq % Ring;
          bit waits;
          if (record_dep > 0 && record_dep < Ring && load_seq - record_dep >= 0 &&
              !load_done[(load_seq - record_dep) % Ring])
            break;
          if (misses >= max_misses) break;
          load_done[slot] = 0;
          waits = l2.demand(record_pc, translate(record_vaddr), large_page, load_seq, lane);
          lane++;
          load_missed[slot] = waits;
          misses += waits;
          window_seq.push_back(load_seq);
          window_run.push_back(0);
          window_count++;
          instructions++;
          loads++;
          load_seq++;
          if (load_seq == 32'h4000_0000) load_seq = 0;
          slots--;
          have_record = 0;
        end
      end
    endfunction

    // DIRECT MODE
    function void present_direct();
      int lane = 0;
      while (lane < NumLanes && direct.size() > 0) begin
        apf_direct_item item = direct[0];
        case (item.op)
          DirectAccess: begin
            // direct accesses wait for nothing but a free demand MSHR
            if (!l2.demand_mshr_free()) break;
            void'(l2.demand(item.pc, item.addr, item.large_page, -1, lane));
            lane++;
            loads++;
            void'(direct.pop_front());
          end
          DirectLane1: begin
            if (lane != 0) break;
            lane = 1;
            void'(direct.pop_front());
          end
          default: begin
            if (lane != 0) break;
            if (item.count == 0) begin
              void'(direct.pop_front());
            end else begin
              item.count--;
              break;
            end
          end
        endcase
      end
    endfunction

    function void queue_access(logic [PcW-1:0] pc, logic [PaW-1:0] addr, bit large_page);
      apf_direct_item item = new;
      item.op = DirectAccess;
      item.pc = pc;
      item.addr = addr;
      item.large_page = large_page;
      direct.push_back(item);
    endfunction

    function void queue_gap(int cycles);
      apf_direct_item item = new;
      item.op = DirectGap;
      item.count = cycles;
      direct.push_back(item);
    endfunction

    function void queue_lane1();
      apf_direct_item item = new;
      item.op = DirectLane1;
      direct.push_back(item);
    endfunction

    function void report();
      $display("core: %0d instructions, %0d loads, %0d busy cycles, IPC %0.3f", instructions,
               loads, cycles_busy, cycles_busy > 0 ? real'(instructions) / real'(cycles_busy) : 0.0);
    endfunction

  endclass

endpackage
