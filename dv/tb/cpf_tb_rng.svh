// xorshift64*, one stream per model so that seeds stay independent
class cpf_tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 1;
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  // integer in [0, bound)
  function int unsigned below(int unsigned bound);
    return int'((next() >> 32) % longint'(bound));
  endfunction

  function bit [LINE_W-1:0] line();
    bit [LINE_W-1:0] data;
    for (int w = 0; w < WORDS_PER_LINE; w++) data[w*64+:64] = next();
    return data;
  endfunction
endclass

// stateless mix, so that never-seen memory reads the same whatever the order
function automatic longint unsigned cpf_tb_mix(longint unsigned x);
  x ^= x >> 30;
  x *= 64'hbf58_476d_1ce4_e5b9;
  x ^= x >> 27;
  x *= 64'h94d0_49bb_1331_11eb;
  x ^= x >> 31;
  return x;
endfunction
