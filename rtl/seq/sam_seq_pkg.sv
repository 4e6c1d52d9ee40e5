// Sequencer state encodings

package sam_seq_pkg;

  // decoder steps
  typedef enum logic [2:0] {
    DEC_IDLE,
    DEC_CTX,
    DEC_LOAD,
    DEC_PASS,
    DEC_JUDGE,
    DEC_DRAIN,
    DEC_HAND
  } dec_state_e;

  // pass kinds
  typedef enum logic [2:0] {
    PASS_NONE,
    PASS_COL,
    PASS_ROW,
    PASS_VOTE,
    PASS_FORCE,
    PASS_STALL
  } pass_kind_e;

  // decoder actions of one cycle
  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_RUN,
    ACT_COL,
    ACT_ROW,
    ACT_JUDGE,
    ACT_END
  } action_e;

  // slot life cycle
  typedef enum logic [3:0] {
    SLOT_FREE   = 4'd0,
    SLOT_FILL   = 4'd1,
    SLOT_CLOSED = 4'd2,
    SLOT_PASS   = 4'd3,
    SLOT_WAIT   = 4'd4,
    SLOT_DECODE = 4'd5,
    SLOT_ENDING = 4'd6,
    SLOT_HANDED = 4'd7,
    SLOT_END    = 4'd8,
    SLOT_HELD   = 4'd9,
    SLOT_REDO   = 4'd10,
    SLOT_REPASS = 4'd11,
    SLOT_REWAIT = 4'd12
  } slot_state_e;

  // count the ones of a 16-bit group
  function automatic logic [4:0] count16(input logic [15:0] bits);
    logic [4:0] total;
    total = '0;
    for (int b = 0; b < 16; b++) begin
      total = total + 5'(bits[b]);
    end
    return total;
  endfunction

endpackage
