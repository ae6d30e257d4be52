// Scheduler and sector buffer types

package sol_itc_pkg;

  import sol_pkg::*;

  localparam int unsigned SEG_W = $clog2(SECTOR_MAX / SUB_BLOCK + 1);
  localparam int unsigned WORD_POS = 16;
  localparam int unsigned SLOT_STATE_W = 3;
  localparam int unsigned MSG_RING_DEPTH = 4;
  localparam int unsigned MSG_RING_W = $clog2(MSG_RING_DEPTH);
  localparam int unsigned PASS_LIMIT = 8;

  typedef enum logic [SLOT_STATE_W-1:0] {
    SLOT_FREE  = 3'd0,
    SLOT_FILL  = 3'd1,
    SLOT_READY = 3'd2,
    SLOT_ITER  = 3'd3,
    SLOT_SEND  = 3'd4,
    SLOT_WAIT  = 3'd5
  } sol_slot_state_e;

  // Writer slot and segment size
  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [SEG_W-1:0]  seg;
  } sol_fill_t;

  // Pass start toward every sector buffer
  typedef struct packed {
    logic              start;
    logic [SLOT_W-1:0] slot;
    logic              first_pass;
    logic [SEG_W-1:0]  seg;
    logic [POS_W-1:0]  bits;
  } sol_pass_cmd_t;

  typedef struct packed {
    logic [SEG_W-1:0] seg;
    logic [POS_W-1:0] bits;
  } sol_geom_t;

  typedef struct packed {
    logic done;
    logic changed;
  } sol_pass_rsp_t;

  typedef logic [NEIGHBORS-1:0][ITI_TAPS-1:0][ITI_COEF_W-1:0] sol_iti_taps_t;
  typedef logic [MEM-1:0][GPR_COEF_W-1:0] sol_target_t;

  // Canceller settings of a slot besides its taps
  typedef struct packed {
    logic       load;
    logic [3:0] shift;
    logic       freeze;
  } sol_iti_ctrl_t;

  // Descriptor of the slot in pass
  typedef struct packed {
    logic                        active;
    logic [SLOT_W-1:0]           slot;
    logic [TAG_W-1:0]            tag;
    logic [ROUND_W-1:0]          round;
    logic [PASS_W-1:0]           pass_index;
    logic                        first_pass;
    logic [SEG_W-1:0]            seg;
    logic [POS_W-1:0]            bits;
    sol_det_set_t                det;
    logic [MEM-1:0]              start_state;
    sol_target_t [NTRACKS-1:0]   target;
    sol_iti_taps_t [NTRACKS-1:0] iti_taps;
    sol_iti_ctrl_t [NTRACKS-1:0] iti_ctrl;
    logic                        iti_valid;
  } sol_pass_desc_t;

  // Flags of a one-beat sector
  typedef struct packed {
    logic aborted;
    logic sync_fail;
    logic overrun;
  } sol_one_flags_t;

  typedef struct packed {
    logic       overrun;
    logic       sync_fail;
    logic       aborted;
    logic       cut;
    logic       mismatch;
    logic [1:0] verdicts;
  } sol_itc_evt_t;

  // Round 0 budget, with 0 taken as 1
  function automatic logic [PASS_W-1:0] otf_budget(logic [PASS_W-1:0] otf_passes);
    logic [PASS_W-1:0] budget = otf_passes;
    if (budget == '0) budget = PASS_W'(1);
    if (budget > PASS_W'(PASS_LIMIT)) budget = PASS_W'(PASS_LIMIT);
    return budget;
  endfunction

  // Total retry budget, capped at the pass limit
  function automatic logic [PASS_W-1:0] retry_total(logic [PASS_W-1:0] retry_passes);
    return (retry_passes > PASS_W'(PASS_LIMIT)) ? PASS_W'(PASS_LIMIT) : retry_passes;
  endfunction

  // Retry round budget min(R, B_retry - used), with R of 0 taken as 1
  function automatic logic [PASS_W-1:0] retry_budget(
      logic [PASS_W-1:0] retry_round, logic [PASS_W-1:0] retry_passes, logic [PASS_W-1:0] used);
    logic [PASS_W-1:0] round_passes = (retry_round == '0) ? PASS_W'(1) : retry_round;
    logic [PASS_W-1:0] left = retry_total(retry_passes) - used;
    return (round_passes < left) ? round_passes : left;
  endfunction

endpackage
