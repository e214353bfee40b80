function automatic int chv_sat6(int x);
  return (x > `CHV_MSG_MAX) ? `CHV_MSG_MAX : (x < -`CHV_MSG_MAX) ? -`CHV_MSG_MAX : x;
endfunction

function automatic int chv_sat8(int x);
  return (x > `CHV_POST_MAX) ? `CHV_POST_MAX : (x < -`CHV_POST_MAX) ? -`CHV_POST_MAX : x;
endfunction

// shift-add normalization of a magnitude of 0 to 31
function automatic int chv_normalize(int code, int magnitude);
  case (code)
    0: return magnitude;
    1: return magnitude - (magnitude >> 3);
    2: return magnitude - (magnitude >> 2);
    default: return (magnitude >> 1) + (magnitude >> 3);
  endcase
endfunction

// forced posterior, prior turned to saturation against the hard decision
function automatic int chv_forced_post(int post, int prior);
  return chv_sat8(post + ((post < 0) ? `CHV_MSG_MAX : -`CHV_MSG_MAX) - prior);
endfunction

// a 6-bit prior as stored, with -32 read as -31
function automatic int chv_prior_value(bit [5:0] raw);
  int value = int'($signed(raw));
  return value == -32 ? -31 : value;
endfunction

// ones in the newest window bits of a flip history
function automatic int chv_window_count(bit [`CHV_HIST-1:0] history, int window);
  int ones = 0;
  for (int i = 0; i < window && i < `CHV_HIST; i++) ones += history[i];
  return ones;
endfunction

function automatic bit [15:0] chv_lfsr_next(bit [15:0] state);
  return {state[14:0], state[15] ^ state[13] ^ state[12] ^ state[10]};
endfunction

function automatic bit [15:0] chv_offer_key(bit [15:0] state, int slot);
  return state ^ 16'(slot * 16'h9E37);
endfunction
