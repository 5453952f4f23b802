// xorshift64*, so one seed gives the same stimulus in every simulator
class ppl_tb_random;
  static longint unsigned state = 64'h9e37_79b9_7f4a_7c15;

  static function void seed(longint unsigned value);
    state = value ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) begin
      state = 1;
    end
    repeat (4) void'(next());
  endfunction

  static function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  static function int unsigned below(int unsigned limit);
    if (limit <= 1) begin
      return 0;
    end
    return int'((next() >> 32) % limit);
  endfunction

  static function int range(int low, int high);
    return low + int'(below(int'(high - low + 1)));
  endfunction

  static function bit chance(int percent);
    return below(100) < percent;
  endfunction
endclass
