// xorshift generator, one per agent so that streams do not depend on process order
class clm_tb_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    void'(next());
    void'(next());
  endfunction

  function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned bound);
    if (bound == 0) return 0;
    return int'(next() % 64'(bound));
  endfunction

  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(below(int'(high - low + 1)));
  endfunction

  function bit chance(int percent);
    return below(100) < percent;
  endfunction

  function line_t line();
    line_t value;
    for (int i = 0; i < LINE_BITS / 64; i++) value[i*64+:64] = next();
    return value;
  endfunction
endclass

function automatic line_t clm_tb_strb_mask(strb_t strb);
  line_t mask;
  for (int i = 0; i < LINE_BYTES; i++) mask[i*8+:8] = {8{strb[i]}};
  return mask;
endfunction

// contents of a line that memory never saw written
function automatic line_t clm_tb_line_pattern(int port, addr_t line);
  line_t value;
  bit [63:0] word;
  word = line * 64'h9E37_79B9_7F4A_7C15 + 64'(port) * 64'hD1B5_4A32_D192_ED03 + 64'h1234_5678;
  for (int i = 0; i < LINE_BITS / 64; i++) begin
    word ^= word >> 31;
    word *= 64'hBF58_476D_1CE4_E5B9;
    word ^= word >> 29;
    value[i*64+:64] = word | 64'h1;
  end
  return value;
endfunction

function automatic int clm_tb_log2(longint unsigned value);
  int result = 0;
  while ((64'd1 << result) < value) result++;
  return result;
endfunction

function automatic string clm_tb_status_name(int status);
  case (status)
    ST_OK: return "OK";
    ST_BAD_OPCODE: return "BAD_OPCODE";
    ST_BAD_ARG: return "BAD_ARG";
    ST_BUSY: return "BUSY";
    ST_NOT_EMPTY: return "NOT_EMPTY";
    ST_NOT_FREE: return "NOT_FREE";
    ST_NOT_MAPPED: return "NOT_MAPPED";
    ST_HAS_SHARERS: return "HAS_SHARERS";
    ST_ALREADY: return "ALREADY";
    ST_LOG_EMPTY: return "LOG_EMPTY";
    ST_ZERO_FAIL: return "ZERO_FAIL";
    ST_NOT_OWNED: return "NOT_OWNED";
    default: return $sformatf("STATUS_%0d", status);
  endcase
endfunction

function automatic bit clm_tb_member(int value, int set[$]);
  foreach (set[i]) if (set[i] == value) return 1;
  return 0;
endfunction

function automatic bit clm_tb_member_name(string value, string set[$]);
  foreach (set[i]) if (set[i] == value) return 1;
  return 0;
endfunction

// failures end the run at once through $fatal
function automatic void clm_tb_fail(string message);
  $display("FAIL %0t %s", $time, message);
  $fatal(1, message);
endfunction
