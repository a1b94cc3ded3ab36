// Reader and crossbar output activity

// Cycles of each ingress reader by activity, and cycles in which an output had accepted takes
// and moved no row, counted by the throughput monitor while throughput_measuring is set
bit throughput_measuring;
longint throughput_cycles;
longint reader_state_cycles[9][5];
longint output_wait_cycles[9];
longint reader_unknown_cycles[9];

// Clear the counts before a measured window
function automatic void throughput_split_clear();
  throughput_cycles = 0;
  foreach (reader_state_cycles[p, s]) reader_state_cycles[p][s] = 0;
  foreach (output_wait_cycles[p]) output_wait_cycles[p] = 0;
  foreach (reader_unknown_cycles[p]) reader_unknown_cycles[p] = 0;
endfunction

// Print each reader's split and each output's waiting cycles, one line per port, and return
// the cycles in which a reader showed no known state
function automatic longint throughput_split_report(string prefix, int last);
  real cycles;
  longint unknown;
  unknown = 0;
  cycles  = (throughput_cycles == 0) ? 1.0 : real'(throughput_cycles);
  $display(
      "%s reader cycles over %0d measured cycles, and output cycles waiting with takes accepted",
      prefix, throughput_cycles);
  for (int p = 0; p <= last; p++) begin
    $display(
        "%s   port %0d: crossing %5.1f%%, releasing %5.1f%%, waiting for an output %5.1f%%, waiting inside the reader %5.1f%%, idle %5.1f%%; output waiting %5.1f%%",
        prefix, p, 100.0 * reader_state_cycles[p][pza_pkg::READER_CROSSING] / cycles,
        100.0 * reader_state_cycles[p][pza_pkg::READER_RELEASING] / cycles,
        100.0 * reader_state_cycles[p][pza_pkg::READER_WAIT_OUTPUT] / cycles,
        100.0 * reader_state_cycles[p][pza_pkg::READER_WAIT_INSIDE] / cycles,
        100.0 * reader_state_cycles[p][pza_pkg::READER_IDLE] / cycles,
        100.0 * output_wait_cycles[p] / cycles);
    unknown += reader_unknown_cycles[p];
  end
  return unknown;
endfunction
