// =============================================================================
// fu_tb_event.svh
// One input event of a scenario
// =============================================================================
class fu_tb_event;

  int unsigned           event_id;
  int unsigned           gap;
  int unsigned           quiet;
  bit                    calo_aligned;
  bit                    closing      [LINK_COUNT];
  bit                    burst        [LINK_COUNT];
  bit                    fixed        [LINK_COUNT];
  int                    fixed_end    [LINK_COUNT];
  logic           [63:0] words        [LINK_COUNT] [$];
  logic                  lasts        [LINK_COUNT] [$];
  bit                    has_stall;
  stall_profile_t        stall;
  int                    apb_offsets  [         $];
  apb_action_t           apb_actions  [         $];
  int                    reset_offsets[         $];
  int unsigned           reset_lengths[         $];
  int unsigned           reset_percents[        $];
  int                    ready_low_offsets[     $];
  int unsigned           ready_low_lengths[     $];
  int unsigned           planned_close;

  function new(int unsigned id, int unsigned planned_gap);
    event_id = id;
    gap      = planned_gap;
  endfunction

  function int unsigned word_count(int link);
    return words[link].size();
  endfunction

endclass
