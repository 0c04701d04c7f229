// Clock gating rule of the search path
package lcw_gate_pkg;
  import lcw_pkg::*;

  typedef logic [POS_N-1:0][BIT_N-1:0] sent_t;

  // Only the mode and rank of a descriptor decide whether its REs search
  /* verilator lint_off UNUSEDSIGNAL */

  // Rank-1 and SFBC REs do not search
  function automatic logic searches(lcw_desc_t desc);
    return (desc.mode != MODE_SFBC) && (desc.rank_m1 != '0);
  endfunction

  // Lower stage STAGE has the tree position rank - 1 - STAGE
  function automatic logic stage_active(lcw_desc_t desc, int unsigned stage);
    return searches(desc) && (32'(desc.rank_m1) >= stage);
  endfunction

  // Every bit of every position in single-user mode, the top position's in multi-user mode
  function automatic sent_t sent_bits(lcw_desc_t desc, lcw_mod_e [POS_N-1:0] mods);
    sent_t sent;
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned b = 0; b < BIT_N; b++) begin
        sent[k][b] = searches(desc) && (b < mod_bits(mods[k])) &&
            ((desc.mode == MODE_SU && k <= 32'(desc.rank_m1)) ||
             (desc.mode == MODE_MU && k == 32'(desc.rank_m1)));
      end
    end
    return sent;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Slot i of the top position holds a candidate when it is below the L vector's sum
  function automatic logic slot_filled(int unsigned total, int unsigned slot);
    return slot < total;
  endfunction

endpackage
