// Release stage of the barrier build's divergence unit
//
// The ending group's lanes get their new pcs in the warp's row, and the
// lanes of the new row away from the yield pc are marked for the election.
// Every barrier with a parked thread is checked at once against its mask,
// and a BSSY on a valid barrier gets its clash check.

module cws_div_barrier_release
  import cws_pkg::*;
(
    input  logic [    NUM_LANES-1:0]                i_group,
    input  logic                                    i_check,
    input  logic [       CBAR_W-1:0]                i_barrier,
    input  logic [    NUM_LANES-1:0]                i_merge,
    input  logic [    NUM_LANES-1:0]                i_taken,
    input  logic [         PC_W-1:0]                i_target,
    input  logic [         PC_W-1:0]                i_other_pc,
    input  logic [    NUM_LANES-1:0][     PC_W-1:0] i_row,
    input  logic [NUM_CBARRIERS-1:0][NUM_LANES-1:0] i_masks,
    input  logic [    NUM_LANES-1:0]                i_live,
    input  logic [    NUM_LANES-1:0]                i_ready,
    input  logic [    NUM_LANES-1:0]                i_parked,
    input  logic [    NUM_LANES-1:0][   CBAR_W-1:0] i_park_bar,
    input  logic [NUM_CBARRIERS-1:0]                i_bar_valid,
    output logic [    NUM_LANES-1:0][     PC_W-1:0] o_row,
    output logic [    NUM_LANES-1:0]                o_moved,
    output logic [    NUM_LANES-1:0]                o_ready,
    output logic [    NUM_LANES-1:0]                o_parked,
    output logic [NUM_CBARRIERS-1:0]                o_bar_valid,
    output logic                                    o_clash
);

  logic [NUM_CBARRIERS-1:0][NUM_LANES-1:0] at_barrier;
  logic [NUM_CBARRIERS-1:0]                named;
  logic [NUM_CBARRIERS-1:0]                blocked;
  logic [NUM_CBARRIERS-1:0]                released;
  logic [    NUM_LANES-1:0]                freed;

  // New pcs of the ending group
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (!i_merge[l]) begin
        o_row[l] = i_row[l];
      end else if (i_taken[l]) begin
        o_row[l] = i_target;
      end else begin
        o_row[l] = i_other_pc;
      end
      o_moved[l] = (o_row[l] != i_other_pc);
    end
  end

  // Named barriers and their live members away from them
  always_comb begin
    for (int n = 0; n < NUM_CBARRIERS; n++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        at_barrier[n][l] = i_parked[l] && (i_park_bar[l] == CBAR_W'(n));
      end
      named[n] = (at_barrier[n] != '0);
      blocked[n] = ((i_masks[n] & i_live & ~at_barrier[n]) != '0);
      released[n] = named[n] && (!i_bar_valid[n] || !blocked[n]);
    end
  end

  // Threads of released barriers
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      freed[l] = i_parked[l] && released[i_park_bar[l]];
    end
  end

  assign o_ready = i_ready | freed;
  assign o_parked = i_parked & ~freed;
  assign o_bar_valid = i_bar_valid & ~released;

  // A live member of the old mask outside the group
  assign o_clash = i_check && ((i_masks[i_barrier] & i_live & ~i_group) != '0);

endmodule
