// Scheduler slot choice

module sol_itc_pick
  import sol_pkg::*;
  import sol_itc_pkg::*;
(
    input  sol_slot_state_e [SLOTS-1:0]             state,
    input  logic            [SLOTS-1:0][SLOTS-1:0]  older,
    input  logic            [SLOTS-1:0]             slot_cut,
    input  logic            [SLOTS-1:0][PASS_W-1:0] slot_passes,
    // Only the retry budget of each slot's detection settings is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  sol_det_set_t    [SLOTS-1:0]             slot_det,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [SLOTS-1:0]             all_seen,
    input  logic            [SLOTS-1:0]             any_fail,
    input  logic                                    eng_busy,
    input  logic            [SLOT_W-1:0]            eng_slot,
    output logic            [SLOTS-1:0]             in_fill,
    output logic            [SLOTS-1:0]             needs_pass,
    output logic            [SLOT_W-1:0]            need_slot,
    output logic                                    any_free,
    output logic                                    can_alloc,
    output logic                                    alloc_from_wait,
    output logic            [SLOT_W-1:0]            alloc_slot,
    output logic            [SLOTS-1:0]             cut_now,
    output logic                                    idle_cut,
    output logic            [SLOT_W-1:0]            idle_cut_slot,
    output logic            [SLOTS-1:0]             wait_release,
    output logic            [SLOTS-1:0]             wait_retry
);

  // Slot classes, oldest first in allocation order
  logic [SLOTS-1:0] free_vec, in_wait, occupied;
  logic [SLOTS-1:0] oldest_occ, oldest_need, oldest_wait;
  logic any_wait, pressure;
  logic [SLOT_W-1:0] free_slot, wait_slot;

  always_comb begin
    free_slot = '0;
    need_slot = '0;
    wait_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      free_vec[s] = (state[s] == SLOT_FREE);
      if (free_vec[s]) free_slot = SLOT_W'(s);
    end
    for (int s = 0; s < SLOTS; s++) begin
      in_fill[s] = (state[s] == SLOT_FILL);
      in_wait[s] = (state[s] == SLOT_WAIT);
      occupied[s] = !free_vec[s];
      needs_pass[s] = (state[s] == SLOT_READY) || (state[s] == SLOT_ITER && !slot_cut[s]);
    end
    for (int s = 0; s < SLOTS; s++) begin
      oldest_occ[s]  = occupied[s];
      oldest_need[s] = needs_pass[s];
      oldest_wait[s] = in_wait[s];
      for (int j = 0; j < SLOTS; j++) begin
        if (j != s && older[j][s] && occupied[j]) oldest_occ[s] = 1'b0;
        if (j != s && older[j][s] && needs_pass[j]) oldest_need[s] = 1'b0;
        if (j != s && older[j][s] && in_wait[j]) oldest_wait[s] = 1'b0;
      end
      if (oldest_need[s]) need_slot = SLOT_W'(s);
      if (oldest_wait[s]) wait_slot = SLOT_W'(s);
    end
    any_free = |free_vec;
    any_wait = |in_wait;
    pressure = !any_free && (|in_fill);

    // Take the oldest waiting slot when none is free, so that a delivered sector never causes an overrun
    can_alloc = any_free || any_wait;
    alloc_from_wait = !any_free && any_wait;
    alloc_slot = any_free ? free_slot : wait_slot;
  end

  // Pressure, cut and retry decisions
  logic stuck, wait_cut;

  always_comb begin
    cut_now = '0;
    idle_cut = 1'b0;
    idle_cut_slot = '0;
    wait_release = '0;
    wait_retry = '0;

    // Release the oldest waiting slot under pressure, else cut the oldest occupied one
    wait_cut = pressure && any_wait;
    stuck = (&in_wait);
    for (int s = 0; s < SLOTS; s++) begin
      if (pressure && !any_wait && oldest_occ[s] && !slot_cut[s] &&
          (state[s] inside {SLOT_READY, SLOT_ITER})) begin
        cut_now[s] = 1'b1;
      end
      if (state[s] == SLOT_ITER && slot_cut[s] && !(eng_busy && eng_slot == SLOT_W'(s))) begin
        idle_cut = 1'b1;
        idle_cut_slot = SLOT_W'(s);
      end
      if (in_wait[s]) begin
        if ((wait_cut && oldest_wait[s]) || slot_cut[s]) begin
          wait_release[s] = 1'b1;
        end else if (all_seen[s]) begin
          if (!any_fail[s] || slot_passes[s] >= retry_total(slot_det[s].retry_passes)) begin
            wait_release[s] = 1'b1;
          end else if (any_free) begin
            wait_retry[s] = 1'b1;
          end else if (stuck && oldest_wait[s]) begin
            // Every slot waits for a free one, so give up the oldest retry
            wait_release[s] = 1'b1;
          end
        end
      end
    end
  end

endmodule
