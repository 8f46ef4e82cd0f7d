// Seeded random stream

// Test content draws from one stream and bus timing from another, so that a change in the
// design's timing does not change the programs and data of a test
class ceu_rand;
  static logic [63:0] state = 64'h9E37_79B9_7F4A_7C15;
  static logic [63:0] timing_state = 64'h2545_F491_4F6C_DD1D;

  // Hash a readable seed name into the stream state (FNV-1a)
  static function logic [63:0] hash(string name);
    logic [63:0] value = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      value ^= 64'(name[i]);
      value *= 64'h0000_0100_0000_01B3;
    end
    return (value == 0) ? 64'd1 : value;
  endfunction

  static function void seed_name(string name);
    state = hash(name);
    timing_state = hash({name, "/timing"});
  endfunction

  // xorshift64*
  static function logic [31:0] step(inout logic [63:0] stream);
    logic [63:0] product;
    stream ^= stream >> 12;
    stream ^= stream << 25;
    stream ^= stream >> 27;
    product = stream * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  static function logic [31:0] next();
    return step(state);
  endfunction

  static function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + (next() % (high - low + 1));
  endfunction

  static function bit percent(int unsigned chance);
    return range(0, 99) < chance;
  endfunction

  static function int unsigned timing_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + (step(timing_state) % (high - low + 1));
  endfunction

  static function bit timing_percent(int unsigned chance);
    return timing_range(0, 99) < chance;
  endfunction
endclass
