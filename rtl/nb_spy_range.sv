`include "nb_assert.svh"

module nb_spy_range
  import nb_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // ring held by the stopped capture
    input  spy_index_t first_i,
    input  spy_count_t count_i,
    // range of the accepted command
    input  logic       load_i,
    input  spy_index_t start_i,
    input  spy_count_t len_i,
    // walk
    input  logic       step_i,
    input  logic       cancel_i,
    output spy_index_t index_o,
    output spy_count_t left_o
);

  spy_index_t offset_q;
  spy_count_t left_q;
  logic newest;

  // The ring cannot change during a walk, because ARM is refused while a readout or playback
  // runs, so the wrap point and the ring index come from the capture state and are not kept here.
  assign newest = (spy_count_t'(offset_q) + spy_count_t'(1)) == count_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      left_q   <= '0;
    end else begin
      if (load_i) begin
        offset_q <= start_i;
        left_q   <= len_i;
      end else begin
        // past the newest entry, back to the oldest
        if (step_i) begin
          offset_q <= newest ? '0 : offset_q + spy_index_t'(1);
          left_q   <= left_q - spy_count_t'(1);
        end
        if (cancel_i) begin
          left_q <= '0;
        end
      end
    end
  end

  assign index_o = first_i + offset_q;
  assign left_o  = left_q;

  // checks
  `NB_ASSERT_NEVER(load_and_step, load_i && step_i)
  `NB_ASSERT(step_with_entries, step_i |-> left_q != '0)
  `NB_ASSERT(range_in_ring,
             load_i |-> (spy_count_t'(start_i) < count_i) && (len_i != '0) && (len_i <= count_i))
  `NB_ASSERT(offset_in_ring, left_q != '0 |-> spy_count_t'(offset_q) < count_i)
  `NB_ASSERT(ring_held, left_q != '0 |-> $stable(first_i) && $stable(count_i))
  `NB_ASSERT(first_without_wrap, count_i != spy_count_t'(SpyEntries) |-> first_i == '0)
  `NB_ASSERT_KNOWN(state_known, {offset_q, left_q})
  `NB_COVER(cover_wrap, step_i && newest && (left_q != spy_count_t'(1)))

endmodule
