package apf_sys_pkg;
  import apf_pkg::*;
  import apf_l2_pkg::*;
  import apf_l2_tb_pkg::*;

  import "DPI-C" function int apf_trace_open(input string path);
  import "DPI-C" function void apf_trace_close(input int handle);
  import "DPI-C" function longint apf_trace_line_number(input int handle);
  import "DPI-C" function int apf_trace_next(input int handle, output int kind, output int count,
                                             output longint unsigned pc,
                                             output longint unsigned vaddr, output int dep);

  // ENGINE REGISTERS
  // The few offsets and values of sw/apf_regs.h that the system test uses
  localparam int unsigned EngRegCtrl = 'h008;
  localparam int unsigned EngRegStatus = 'h010;
  localparam int unsigned EngCtrlReset = 'h00000FF3;
  localparam int unsigned EngCtrlEnable = 'h1;
  localparam int unsigned EngStatusInflightMask = 'h3F;
  localparam int unsigned EngStatusSweep = 'h100;
  localparam int unsigned EngStatusTimeout = 'h200;
  localparam int unsigned EngCntSpurious = 'h30C;
  localparam int unsigned EngCntTimeout = 'h310;

  function automatic int unsigned eng_reg_static(int unsigned engine);
    return 'h100 + 'h20 * engine;
  endfunction

  function automatic int unsigned eng_ctrl_adaptive(int unsigned engine);
    return 1 << (8 + engine);
  endfunction

  // level row: distance, degree, L2 fill
  function automatic int unsigned eng_row(int unsigned distance, int unsigned degree);
    return (distance & 'h7F) | ((degree & 'hF) << 8) | (1 << 16);
  endfunction

  // TARGETS
  localparam real CoverageTarget = 0.90;
  localparam real AccuracyTarget = 0.80;
  localparam real TimelyTarget = 0.80;
  localparam real ListWalkTarget = 0.50;
  localparam int HitLatencyLimit = 8;  // a read hit that meets no other op

  // READ FEEDER
  // Reads leave in order, each to the first port that has nothing waiting, so one port's
  // backpressure cannot let the other run ahead of it. A slot comes every period cycles and hands
  // out up to group reads, all of them in one cycle or none.
  class sys_feeder;
    l2_upstream upstream[NumPorts];
    upstream_item_t items[$];
    int period = 1;
    int group = NumPorts;
    int wait_left;

    function new(l2_upstream port0, l2_upstream port1);
      upstream[0] = port0;
      upstream[1] = port1;
    endfunction

    function bit idle();
      return items.size() == 0;
    endfunction

    // After the upstream drivers have seen the cycle
    function void tick();
      int free[$];
      int count;
      if (wait_left > 0) begin
        wait_left--;
        return;
      end
      if (items.size() == 0) return;
      for (int port = 0; port < NumPorts; port++)
        if (upstream[port].items.size() == 0 && !upstream[port].valid_next) free.push_back(port);
      count = items.size() < group ? items.size() : group;
      if (free.size() < count) return;
      for (int index = 0; index < count; index++) begin
        upstream[free[index]].items.push_back(items.pop_front());
        upstream[free[index]].present();
      end
      wait_left = period - 1;
    endfunction
  endclass

  // CORE AND L1
  // The core replays a kernel trace as the engine testbench's core model does (two instructions a
  // cycle, a window of 128, loads waiting on their producer). Loads look up a 32 KiB 8-way LRU
  // L1, and a miss sends a read to the L2 through the feeder. Loads of a line already missing
  // wait for that read, and at most 16 lines miss at once.
  class sys_core;
    int width = 2;
    int window = 128;
    int max_misses = 16;
    int l1_sets = 64;
    int l1_ways = 8;
    longint pause_at = -1;  // loads dispatched before the core holds

    // statistics
    longint instructions;
    longint loads;
    longint l1_misses;

    localparam int Ring = 1024;
    l2_upstream upstream[NumPorts];
    sys_feeder feeder;
    int trace = -1;
    string trace_path;
    bit trace_done = 1;
    bit have_record;
    int record_kind;
    int record_count;
    longint unsigned record_pc;
    longint unsigned record_vaddr;
    int record_dep;
    int window_seq[$];  // load sequence, or -1 for a run of other instructions
    int window_run[$];
    int window_count;
    bit load_done[Ring];
    int load_seq;
    int waiting[line_t][$];  // loads of each line missing in the L1
    line_t l1[int][$];  // lines of each set, most recent first
    string error;

    function new(l2_upstream port0, l2_upstream port1, sys_feeder feeder);
      upstream[0] = port0;
      upstream[1] = port1;
      this.feeder = feeder;
      foreach (upstream[port]) upstream[port].keep_completions = 1;
    endfunction

    function string start_trace(string path);
      trace = apf_trace_open(path);
      if (trace < 0) return $sformatf("cannot open trace %s", path);
      trace_path = path;
      trace_done = 0;
      have_record = 0;
      return "";
    endfunction

    // Nothing in the window and no read out, at the end of the trace or at the pause
    function bit idle();
      return (trace_done || paused()) && window_count == 0 && waiting.size() == 0;
    endfunction

    function bit paused();
      return pause_at >= 0 && loads >= pause_at;
    endfunction

    // L1
    function bit l1_hit(line_t line);
      int set = int'(line % line_t'(l1_sets));
      if (!l1.exists(set)) return 0;
      foreach (l1[set][way])
        if (l1[set][way] == line) begin
          l1[set].delete(way);
          l1[set].push_front(line);
          return 1;
        end
      return 0;
    endfunction

    function void l1_fill(line_t line);
      int set = int'(line % line_t'(l1_sets));
      l1[set].push_front(line);
      if (l1[set].size() > l1_ways) void'(l1[set].pop_back());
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
    // Called after the upstream drivers have seen the cycle's responses
    function void tick();
      foreach (upstream[port]) begin
        while (upstream[port].completions.size() > 0) begin
          completion_t done = upstream[port].completions.pop_front();
          if (done.op != ReqRead) continue;
          if (!waiting.exists(done.line)) begin
            error = $sformatf("read data for line %h that no load waits for", done.line);
            continue;
          end
          foreach (waiting[done.line][i]) load_done[waiting[done.line][i] % Ring] = 1;
          waiting.delete(done.line);
          l1_fill(done.line);
        end
      end
      retire();
      if (!trace_done && !paused()) dispatch();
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
          logic [PaW-1:0] addr = record_vaddr[PaW-1:0];
          line_t line = addr[PaW-1:LineOffW];
          if (paused()) break;
          if (record_dep > 0 && record_dep < Ring && load_seq - record_dep >= 0 &&
              !load_done[(load_seq - record_dep) % Ring])
            break;
          if (waiting.exists(line)) begin
            waiting[line].push_back(load_seq);
            load_done[slot] = 0;
          end else if (l1_hit(line)) begin
            load_done[slot] = 1;
          end else begin
            if (waiting.size() >= max_misses) break;
            send_read(record_pc, addr);
            waiting[line].push_back(load_seq);
            load_done[slot] = 0;
          end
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

    // Every trace maps its data on 2 MiB pages, so the physical address is the virtual one.
    function void send_read(logic [PcW-1:0] pc, logic [PaW-1:0] addr);
      upstream_item_t item;
      item.kind = ItemRead;
      item.line = addr[PaW-1:LineOffW];
      item.offset = int'(addr[LineOffW-1:0]);
      item.pc = pc;
      item.large_page = 1;
      feeder.items.push_back(item);
      l1_misses++;
    endfunction
  endclass

  // Read of one line from a fixed PC, for the synthetic streams
  function automatic upstream_item_t stream_item(line_t line, logic [PcW-1:0] pc);
    upstream_item_t item;
    item.kind = ItemRead;
    item.line = line;
    item.offset = 0;
    item.pc = pc;
    item.large_page = 1;
    return item;
  endfunction

  function automatic real ratio(longint numerator, longint denominator);
    return denominator > 0 ? real'(numerator) / real'(denominator) : 0.0;
  endfunction

endpackage
