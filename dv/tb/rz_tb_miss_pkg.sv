// Miss-path records kept by the monitors bound into the L2 banks
package rz_tb_miss_pkg;
  import rz_pkg::*;
  import rz_tb_cfg_pkg::*;

  localparam int NumMshr = 64;

  // MSHR table of every bank
  bit mshr_busy[NumBanks][NumMshr];
  bit mshr_read_sent[NumBanks][NumMshr];
  bit mshr_filled[NumBanks][NumMshr];
  longint unsigned mshr_line[NumBanks][NumMshr];
  longint mshr_alloc_cycle[NumBanks][NumMshr];
  longint mshr_read_cycle[NumBanks][NumMshr];
  longint mshr_fill_cycle[NumBanks][NumMshr];
  int mshr_count[NumBanks];

  // Sums over the measuring window
  bit window_open;
  longint inflight_sum[NumBanks];
  int inflight_peak[NumBanks];
  longint full_cycles[NumBanks];
  longint window_cycles[NumBanks];
  longint allocations[NumBanks];
  longint frees[NumBanks];
  longint lifetime_sum[NumBanks];
  longint to_read_sum[NumBanks];
  longint memory_sum[NumBanks];
  longint replay_sum[NumBanks];
  longint commits[NumBanks];
  longint retries[NumBanks];
  longint head_waits[NumBanks];
  int head_wait_run[NumBanks];
  int head_wait_longest[NumBanks];

  // Totals since time 0
  longint total_allocations[NumBanks];
  longint total_frees[NumBanks];

  int errors;

  function automatic longint now();
    return longint'($time / ClkPeriod);
  endfunction

  function automatic void monitor_error(string text);
    errors++;
    if (errors <= 20 || errors % 500 == 0) $display("MONITOR ERROR @%0d: %s", now(), text);
  endfunction

  function automatic void clear_window();
    foreach (inflight_sum[b]) begin
      inflight_sum[b] = 0;
      inflight_peak[b] = 0;
      full_cycles[b] = 0;
      window_cycles[b] = 0;
      allocations[b] = 0;
      frees[b] = 0;
      lifetime_sum[b] = 0;
      to_read_sum[b] = 0;
      memory_sum[b] = 0;
      replay_sum[b] = 0;
      commits[b] = 0;
      retries[b] = 0;
      head_waits[b] = 0;
      head_wait_longest[b] = 0;
    end
  endfunction

  // Crossbar events of one watched CU and its watched lines, and the drain
  // commands sent to that CU
  typedef enum int {
    EventOffer,
    EventAccept,
    EventCommit,
    EventRetry,
    EventDrainCmd
  } event_e;

  typedef struct {
    longint cycle;
    int bank;
    longint unsigned line;
    event_e what;
    rz_xreq_kind_e kind;
    rz_lane_e lane;
    bit drain;
  } bank_event_t;

  int watch_cu = -1;
  bit watch_reads;
  bit watch_lines[longint unsigned];
  bank_event_t watch_events[$];

  function automatic void note_event(int bank, longint unsigned line, event_e what,
                                     rz_xreq_kind_e kind, rz_lane_e lane, bit drain);
    bank_event_t e;
    e.cycle = now();
    e.bank = bank;
    e.line = line;
    e.what = what;
    e.kind = kind;
    e.lane = lane;
    e.drain = drain;
    watch_events.push_back(e);
  endfunction

endpackage
