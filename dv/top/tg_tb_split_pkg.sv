// ============================================================================
// tg_tb_split_pkg.sv : Counters of the split path monitor
// ============================================================================

package tg_tb_split_pkg;

  // Refusal causes
  typedef enum int {
    REFUSE_HINT,
    REFUSE_GONE,
    REFUSE_NO_WORK,
    REFUSE_GALLOP,
    REFUSE_MERGE,
    REFUSE_KILL,
    REFUSE_CAUSES
  } refuse_e;

  // Hand-over phases, each from the end of the one before
  typedef enum int {
    PHASE_HOLD,
    PHASE_REGISTER,
    PHASE_SEND,
    PHASE_FILL,
    PHASE_FIRST_READ,
    PHASES
  } phase_e;

  bit     enabled = 1'b0;
  bit     started = 1'b0;

  // window counts
  longint idle_sum;
  longint seek_sum;
  longint held_sum;
  longint filling_sum;
  longint split_phase;
  longint no_donor;
  longint no_target;
  longint back_to_back;
  longint issued;
  longint taken;
  longint accepted;
  longint refused         [REFUSE_CAUSES];
  longint open_refused;
  longint handovers;
  longint handover_cycles;
  longint phase_cycles    [PHASES];

  // whole run
  longint total_taken;
  longint total_accepted;
  longint total_within;
  longint total_refused   [REFUSE_CAUSES];
  longint total_open;
  longint total_handovers;
  longint total_cycles;
  longint total_phase     [PHASES];
  longint longest;

  // Split hint check, on in every run
  longint hint_refusals;
  longint hint_repeats;

  // Times of each hand-over, by query and new chunk
  longint t_take          [int];
  longint t_phase         [int][PHASES];

  function automatic int key_of(int query, int chunk);
    return (query << 16) | chunk;
  endfunction

  function automatic void clear_window();
    idle_sum        = 0;
    seek_sum        = 0;
    held_sum        = 0;
    filling_sum     = 0;
    split_phase     = 0;
    no_donor        = 0;
    no_target       = 0;
    back_to_back    = 0;
    issued          = 0;
    taken           = 0;
    accepted        = 0;
    open_refused    = 0;
    handovers       = 0;
    handover_cycles = 0;
    foreach (refused[i]) refused[i] = 0;
    foreach (phase_cycles[i]) phase_cycles[i] = 0;
  endfunction

  function automatic void refuse(refuse_e cause);
    refused[cause]++;
    total_refused[cause]++;
  endfunction

  // A phase ends; the hand-over is complete at its first read.
  function automatic void mark(int key, phase_e phase, longint now);
    longint from;
    if (!t_take.exists(key)) return;
    from = (phase == PHASE_HOLD) ? t_take[key] : t_phase[key][phase-1];
    t_phase[key][phase] = now;
    phase_cycles[phase] += now - from;
    total_phase[phase] += now - from;
    if (phase == PHASE_FIRST_READ) begin
      handovers++;
      handover_cycles += now - t_take[key];
      total_handovers++;
      total_cycles += now - t_take[key];
      if (now - t_take[key] > longest) longest = now - t_take[key];
      t_take.delete(key);
      t_phase.delete(key);
    end
  endfunction

endpackage
