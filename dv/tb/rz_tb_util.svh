// Random numbers, error counting and address helpers

// splitmix64, so a seed gives the same run whatever the thread order
longint unsigned rng_state = 64'h1234_5678_9ABC_DEF1;

function automatic void rng_seed(longint unsigned seed);
  rng_state = seed ^ 64'h5DEE_CE66_D1CE_4E5B;
endfunction

function automatic longint unsigned rng64();
  longint unsigned z;
  rng_state += 64'h9E37_79B9_7F4A_7C15;
  z = rng_state;
  z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
  return z ^ (z >> 31);
endfunction

function automatic int unsigned rng_below(int unsigned bound);
  if (bound == 0) return 0;
  return int'(rng64() % longint'(bound));
endfunction

function automatic int rng_range(int low, int high);
  return low + int'(rng_below(high - low + 1));
endfunction

function automatic bit rng_pct(int unsigned pct);
  return rng_below(100) < pct;
endfunction

function automatic bit [511:0] rng_line();
  bit [511:0] line;
  for (int i = 0; i < 8; i++) line[64*i+:64] = rng64();
  return line;
endfunction

// Error accounting
longint tb_cycle;
int tb_error_count;
bit tb_clean_fields;

function automatic void tb_error(string msg);
  tb_error_count++;
  if (tb_error_count <= 40) $display("TB ERROR @%0d: %s", tb_cycle, msg);
  if (tb_error_count == 40) $display("TB ERROR: further errors are counted but not printed");
endfunction

function automatic void tb_note(string msg);
  $display("@%0d %s", tb_cycle, msg);
endfunction

// Address map
function automatic int bank_of(longint unsigned addr);
  if (NumBanks == 1) return 0;
  return int'((addr >> 6) % NumBanks);
endfunction

function automatic int port_of(longint unsigned addr);
  return (NumBanks > 1) ? bank_of(addr) / 2 : 0;
endfunction

function automatic longint unsigned line_of(longint unsigned addr);
  return (addr >> 6) & ((64'd1 << LineAddrW) - 1);
endfunction

// The model takes line addresses as byte addresses of the first byte
function automatic longint ref_line_addr(longint unsigned line);
  return longint'(line << 6);
endfunction

// Text parsing
function automatic bit parse_hex(string text, output longint unsigned value);
  int start = 0;
  value = 0;
  if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) start = 2;
  if (start >= text.len()) return 0;
  for (int i = start; i < text.len(); i++) begin
    byte c = text[i];
    int digit;
    if (c == "_") continue;
    if (c >= "0" && c <= "9") digit = c - "0";
    else if (c >= "a" && c <= "f") digit = c - "a" + 10;
    else if (c >= "A" && c <= "F") digit = c - "A" + 10;
    else return 0;
    value = (value << 4) | longint'(digit);
  end
  return 1;
endfunction

function automatic bit parse_dec(string text, output longint value);
  value = 0;
  if (text.len() == 0) return 0;
  for (int i = 0; i < text.len(); i++) begin
    byte c = text[i];
    if (c < "0" || c > "9") return 0;
    value = value * 10 + longint'(c - "0");
  end
  return 1;
endfunction

// Split a line at white space, dropping a trailing comment
function automatic void split_words(string text, ref string words[$]);
  string word = "";
  words.delete();
  for (int i = 0; i < text.len(); i++) begin
    byte c = text[i];
    if (c == "#") break;
    if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
      if (word.len() != 0) words.push_back(word);
      word = "";
    end else begin
      word = {word, string'(c)};
    end
  end
  if (word.len() != 0) words.push_back(word);
endfunction
