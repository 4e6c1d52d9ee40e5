// Decode context helpers of the unit testbenches

package sam_unit_ctx_pkg;
  import sam_pkg::*;

  // Kept apart from sam_unit_pkg, because most unit testbenches have no decode contexts and do not
  // compile the context interface.
  function automatic void clear_contexts(virtual sam_blkctx_if ctx);
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx.active[c] = 1'b0;
      ctx.slot[c] = '0;
      ctx.bank[c] = '0;
      ctx.eps[c] = '0;
      ctx.erase_row[c] = '0;
      ctx.erase_map[c] = '0;
      ctx.missing_map[c] = '0;
      ctx.four_track[c] = 1'b0;
      ctx.flags_en[c] = 1'b0;
      ctx.flag_limit[c] = '0;
    end
    ctx.prio = '0;
  endfunction
endpackage
