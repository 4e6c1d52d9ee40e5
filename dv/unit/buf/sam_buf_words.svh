// Buffer macro words

// The including module defines SAM_BUF_INST as the path to its sam_buf instance. Generate blocks
// cannot be indexed by a variable, so each slot and slice is picked by a case.

// read one word of a slot, one function per slice
for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_buf_slice
  function automatic word_t word(int slot, int row);
    case (slot)
      0: return `SAM_BUF_INST.g_bank[slice].u_bank.g_slot[0].u_ram.g_256x128.u_macro.u_model.mem[row];
      1: return `SAM_BUF_INST.g_bank[slice].u_bank.g_slot[1].u_ram.g_256x128.u_macro.u_model.mem[row];
      2: return `SAM_BUF_INST.g_bank[slice].u_bank.g_slot[2].u_ram.g_256x128.u_macro.u_model.mem[row];
      3: return `SAM_BUF_INST.g_bank[slice].u_bank.g_slot[3].u_ram.g_256x128.u_macro.u_model.mem[row];
      4: return `SAM_BUF_INST.g_bank[slice].u_bank.g_slot[4].u_ram.g_256x128.u_macro.u_model.mem[row];
      default: return `SAM_BUF_INST.g_bank[slice].u_bank.g_slot[5].u_ram.g_256x128.u_macro.u_model.mem[row];
    endcase
  endfunction
end

// read one word by slot, slice and row
function automatic word_t buffer_word(int slot, int slice, int row);
  case (slice)
    0: return g_buf_slice[0].word(slot, row);
    1: return g_buf_slice[1].word(slot, row);
    2: return g_buf_slice[2].word(slot, row);
    3: return g_buf_slice[3].word(slot, row);
    4: return g_buf_slice[4].word(slot, row);
    5: return g_buf_slice[5].word(slot, row);
    6: return g_buf_slice[6].word(slot, row);
    7: return g_buf_slice[7].word(slot, row);
    8: return g_buf_slice[8].word(slot, row);
    9: return g_buf_slice[9].word(slot, row);
    default: return g_buf_slice[10].word(slot, row);
  endcase
endfunction
