// Directed case files: one operation per line, one thread per wavefront
class rz_tb_case_op;
  string kind;
  int line_no;
  longint unsigned addr;
  longint unsigned value;
  longint unsigned compare;
  bit [63:0] mask = '1;
  int amo;
  int order;
  int scope;
  int size = 8;
  int bytes = 8;
  int cycles;
  int cu2;
  int wf2;
  int count;
  string reg_name;
  bit [3:0] strb = 4'hF;
  bit [2:0] prot = 3'b001;
  string label;
  int max_latency = -1;
  int expect_err = -1;
endclass

class rz_tb_case_thread;
  int cu;
  int wf;
  bit is_apb;
  rz_tb_case_op ops[$];
endclass

class rz_tb_case;
  rz_tb_env env;
  rz_tb_case_thread threads[$];
  int thread_index[string];
  string path;
  int errors;

  function new(rz_tb_env env);
    this.env = env;
  endfunction

  function void parse_error(int line_no, string msg);
    errors++;
    tb_error($sformatf("%s:%0d: %s", path, line_no, msg));
  endfunction

  function int order_code(string word);
    case (word)
      "relaxed": return RZ_ORD_RELAXED;
      "acquire": return RZ_ORD_ACQUIRE;
      "release": return RZ_ORD_RELEASE;
      "acq_rel": return RZ_ORD_ACQ_REL;
      default: return -1;
    endcase
  endfunction

  function int scope_code(string word);
    case (word)
      "wg": return RZ_SCOPE_WG;
      "agent": return RZ_SCOPE_AGENT;
      "system": return RZ_SCOPE_SYSTEM;
      default: return -1;
    endcase
  endfunction

  function int amo_code(string word);
    longint number;
    case (word)
      "load": return RZ_AMO_LOAD;
      "store": return RZ_AMO_STORE;
      "add": return RZ_AMO_ADD;
      "smin": return RZ_AMO_SMIN;
      "smax": return RZ_AMO_SMAX;
      "umin": return RZ_AMO_UMIN;
      "umax": return RZ_AMO_UMAX;
      "xchg": return RZ_AMO_XCHG;
      "cas": return RZ_AMO_CAS;
      default: ;
    endcase
    // Raw opcodes reach the error path
    if (parse_dec(word, number) && number < 16) return int'(number);
    return -1;
  endfunction

  function rz_tb_case_thread thread_for(string key, int cu, int wf, bit is_apb);
    rz_tb_case_thread th;
    if (!thread_index.exists(key)) begin
      th = new();
      th.cu = cu;
      th.wf = wf;
      th.is_apb = is_apb;
      thread_index[key] = threads.size();
      threads.push_back(th);
    end
    return threads[thread_index[key]];
  endfunction

  // Trailing key=value options
  function bit take_option(string word, rz_tb_case_op op);
    longint number;
    int eq = -1;
    string key;
    string value;
    for (int i = 0; i < word.len(); i++) if (word[i] == "=") begin
      eq = i;
      break;
    end
    if (eq <= 0) return 0;
    key = word.substr(0, eq - 1);
    value = word.substr(eq + 1, word.len() - 1);
    case (key)
      "label": op.label = value;
      "max": begin
        if (!parse_dec(value, number)) return 0;
        op.max_latency = int'(number);
      end
      "err": begin
        if (!parse_dec(value, number)) return 0;
        op.expect_err = int'(number);
      end
      "prot": begin
        if (!parse_dec(value, number)) return 0;
        op.prot = 3'(number);
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  function bit hex_at(string words[$], int index, output longint unsigned value);
    value = 0;
    if (index >= words.size()) return 0;
    return parse_hex(words[index], value);
  endfunction

  function bit dec_at(string words[$], int index, output int value);
    longint number;
    value = 0;
    if (index >= words.size()) return 0;
    if (!parse_dec(words[index], number)) return 0;
    value = int'(number);
    return 1;
  endfunction

  function void parse_mem(string words[$], int line_no);
    longint unsigned addr;
    longint unsigned value;
    int number;
    int second;
    if (words.size() < 2) begin
      parse_error(line_no, "mem needs a command");
      return;
    end
    case (words[1])
      "latency": if (dec_at(words, 2, number)) env.mem.latency = number;
                 else parse_error(line_no, "mem latency <cycles>");
      "backpressure":
        if (dec_at(words, 2, number) && dec_at(words, 3, second))
          env.mem.set_backpressure(number, second);
        else parse_error(line_no, "mem backpressure <ready_pct> <stall_pct>");
      "aw_hold":
        if (dec_at(words, 2, number) && dec_at(words, 3, second) && number < second) begin
          env.mem.aw_hold = number;
          env.mem.aw_period = second;
        end else parse_error(line_no, "mem aw_hold <cycles> <period>");
      "poison": if (hex_at(words, 2, addr)) env.mem.poison_read(addr);
                else parse_error(line_no, "mem poison <addr>");
      "wrerr": if (hex_at(words, 2, addr)) env.mem.poison_write(addr);
               else parse_error(line_no, "mem wrerr <addr>");
      "word":
        if (hex_at(words, 2, addr) && hex_at(words, 3, value)) env.mem.set_word(addr, value, 8);
        else parse_error(line_no, "mem word <addr> <value>");
      default: parse_error(line_no, $sformatf("unknown mem command %s", words[1]));
    endcase
  endfunction

  // Parses the words after the thread prefix
  function void parse_op(string words[$], int first, int line_no, rz_tb_case_thread th);
    rz_tb_case_op op = new();
    string args[$];
    bit ok = 1;
    longint unsigned hex;
    op.line_no = line_no;
    op.kind = words[first];
    for (int i = first + 1; i < words.size(); i++) begin
      if (!take_option(words[i], op)) args.push_back(words[i]);
    end

    if (th.is_apb) begin
      case (op.kind)
        "write": begin
          op.reg_name = (args.size() > 0) ? args[0] : "";
          ok = hex_at(args, 1, op.value);
          if (args.size() > 2) begin
            ok &= hex_at(args, 2, hex);
            op.strb = 4'(hex);
          end
        end
        "check", "poll": begin
          op.reg_name = (args.size() > 0) ? args[0] : "";
          ok = hex_at(args, 1, op.value);
          op.mask = 64'hFFFF_FFFF;
          if (args.size() > 2) ok &= hex_at(args, 2, op.mask);
        end
        "wait": ok = dec_at(args, 0, op.cycles);
        "after": ok = dec_at(args, 0, op.cu2) && dec_at(args, 1, op.wf2) && dec_at(args, 2, op.count);
        default: ok = 0;
      endcase
    end else begin
      case (op.kind)
        "load": begin
          ok = hex_at(args, 0, op.addr);
          if (args.size() > 1) ok &= hex_at(args, 1, op.mask);
        end
        "store": begin
          ok = hex_at(args, 0, op.addr) && hex_at(args, 1, op.value);
          if (args.size() > 2) ok &= dec_at(args, 2, op.bytes);
          if ((op.addr & 64'h3F) + op.bytes > 64) ok = 0;
        end
        "atomic": begin
          op.amo = (args.size() > 0) ? amo_code(args[0]) : -1;
          op.order = (args.size() > 1) ? order_code(args[1]) : -1;
          op.scope = (args.size() > 2) ? scope_code(args[2]) : -1;
          ok = op.amo >= 0 && op.order >= 0 && op.scope >= 0;
          ok &= hex_at(args, 3, op.addr) && dec_at(args, 4, op.size) && hex_at(args, 5, op.value);
          if (args.size() > 6) ok &= hex_at(args, 6, op.compare);
          ok &= (op.size == 4 || op.size == 8);
        end
        "fence": begin
          op.order = (args.size() > 0) ? order_code(args[0]) : -1;
          op.scope = (args.size() > 1) ? scope_code(args[1]) : -1;
          ok = op.order >= 0 && op.scope >= 0;
        end
        "wait": ok = dec_at(args, 0, op.cycles);
        "join": ok = 1;
        "spin": begin
          ok = hex_at(args, 0, op.addr) && dec_at(args, 1, op.size) && hex_at(args, 2, op.value);
          op.order = (args.size() > 3) ? order_code(args[3]) : -1;
          op.scope = (args.size() > 4) ? scope_code(args[4]) : -1;
          ok &= op.order >= 0 && op.scope >= 0 && (op.size == 4 || op.size == 8);
        end
        "after": ok = dec_at(args, 0, op.cu2) && dec_at(args, 1, op.wf2) && dec_at(args, 2, op.count);
        default: ok = 0;
      endcase
      if (op.kind == "after" && (op.cu2 >= NumCu || op.wf2 >= MaxWaves)) ok = 0;
    end

    if (!ok) begin
      parse_error(line_no, $sformatf("cannot read '%s' line", op.kind));
      return;
    end
    th.ops.push_back(op);
  endfunction

  function bit load(string file_path);
    int fd;
    int line_no = 0;
    string text;
    string words[$];
    path = file_path;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      parse_error(0, "cannot open case file");
      return 0;
    end
    while (!$feof(fd)) begin
      text = "";
      if ($fgets(text, fd) == 0) break;
      line_no++;
      split_words(text, words);
      if (words.size() == 0) continue;
      if (words[0] == "mem") begin
        parse_mem(words, line_no);
      end else if (words[0] == "apb") begin
        if (words.size() < 2) parse_error(line_no, "apb needs an operation");
        else parse_op(words, 1, line_no, thread_for("apb", 0, 0, 1'b1));
      end else if (words[0] == "cu" && words.size() >= 5 && words[2] == "wf") begin
        int cu;
        int wf;
        if (!dec_at(words, 1, cu) || !dec_at(words, 3, wf)) begin
          parse_error(line_no, "cu <c> wf <w> expected");
        end else if (cu >= NumCu || wf >= MaxWaves) begin
          parse_error(line_no, $sformatf("cu %0d wf %0d does not exist in this build (%0d CUs)",
                                         cu, wf, NumCu));
        end else begin
          parse_op(words, 4, line_no, thread_for($sformatf("%0d,%0d", cu, wf), cu, wf, 1'b0));
        end
      end else begin
        parse_error(line_no, $sformatf("unknown line starting with '%s'", words[0]));
      end
    end
    $fclose(fd);

    foreach (threads[i]) foreach (threads[i].ops[j]) begin
      rz_tb_case_op op = threads[i].ops[j];
      if (!threads[i].is_apb && op.kind inside {"load", "store", "atomic", "spin"})
        env.mem.touch(op.addr);
    end
    return errors == 0;
  endfunction

  function void apply_options(rz_tb_txn t, rz_tb_case_op op);
    t.label = op.label;
    t.max_latency = op.max_latency;
    t.expect_err = op.expect_err;
  endfunction

  task automatic spin(rz_tb_case_thread th, rz_tb_case_op op);
    longint start = -1;
    longint unsigned want = (op.size == 8) ? op.value : (op.value & 64'hFFFF_FFFF);
    int my_epoch = env.epoch;
    forever begin
      rz_tb_txn t = make_atomic(RZ_AMO_LOAD, op.order, op.scope, op.addr, op.size == 8, 0, 0);
      env.wave_op(th.cu, th.wf, t, 1'b1);
      if (env.epoch != my_epoch || t.aborted) return;
      if (start < 0) start = t.issue_cycle;
      if (!t.rsp_err && t.word() == want) break;
      if (env.cycle - start > env.watchdog_cycles) begin
        env.fail_now($sformatf("%s:%0d: spin on 0x%010h did not see %0h within %0d cycles", path,
                               op.line_no, op.addr, want, env.watchdog_cycles));
      end
    end
    if (op.label.len() != 0) begin
      longint elapsed = env.cycle - start;
      $display("latency %s %0d cycles", op.label, elapsed);
      if (op.max_latency >= 0 && elapsed > op.max_latency)
        tb_error($sformatf("%s took %0d cycles, limit %0d", op.label, elapsed, op.max_latency));
    end
  endtask

  task automatic apb_op(rz_tb_case_op op);
    bit [31:0] data;
    bit slverr;
    case (op.kind)
      "write": begin
        env.apb.write(reg_offset(op.reg_name), 32'(op.value), slverr, op.strb, op.prot);
        if (op.expect_err >= 0 && slverr != op.expect_err[0])
          tb_error($sformatf("%s:%0d: write %s PSLVERR %0d", path, op.line_no, op.reg_name, slverr));
        if (op.expect_err < 0 && slverr)
          tb_error($sformatf("%s:%0d: write %s got PSLVERR", path, op.line_no, op.reg_name));
      end
      "check": begin
        env.apb.read(reg_offset(op.reg_name), data, slverr);
        if (slverr || ((data ^ 32'(op.value)) & 32'(op.mask)) != 0)
          tb_error($sformatf("%s:%0d: %s reads %08h (PSLVERR %0d), expected %08h under mask %08h",
                             path, op.line_no, op.reg_name, data, slverr, op.value, op.mask));
      end
      // Reads until the register matches, bounded by the watchdog
      "poll": begin
        longint start = env.cycle;
        forever begin
          env.apb.read(reg_offset(op.reg_name), data, slverr);
          if (!slverr && ((data ^ 32'(op.value)) & 32'(op.mask)) == 0) break;
          if (env.cycle - start > env.watchdog_cycles) begin
            env.fail_now($sformatf("%s:%0d: watchdog: %s reads %08h (PSLVERR %0d), waiting for %08h under mask %08h",
                                   path, op.line_no, op.reg_name, data, slverr, op.value, op.mask));
          end
          env.wait_cycles(4);
        end
      end
      default: ;
    endcase
  endtask

  task automatic run_thread(rz_tb_case_thread th, semaphore done);
    foreach (th.ops[i]) begin
      rz_tb_case_op op = th.ops[i];
      rz_tb_txn t;
      case (op.kind)
        "wait": #(op.cycles * ClkPeriod);
        "after": while (env.waves[op.cu2][op.wf2].responses < op.count) env.wait_cycles(1);
        default: begin
          if (th.is_apb) begin
            apb_op(op);
          end else begin
            case (op.kind)
              "load": begin
                t = make_load(op.addr, op.mask);
                apply_options(t, op);
                env.wave_op(th.cu, th.wf, t);
              end
              "store": begin
                t = make_store(op.addr, word_mask(op.addr, op.bytes), place_word(op.addr, op.value));
                apply_options(t, op);
                env.wave_op(th.cu, th.wf, t);
              end
              "atomic": begin
                t = make_atomic(op.amo, op.order, op.scope, op.addr, op.size == 8, op.value,
                                op.compare);
                apply_options(t, op);
                env.wave_op(th.cu, th.wf, t);
              end
              "fence": begin
                t = make_fence(op.order, op.scope);
                apply_options(t, op);
                env.wave_op(th.cu, th.wf, t);
              end
              "join": env.wave_join(th.cu, th.wf);
              "spin": spin(th, op);
              default: ;
            endcase
          end
        end
      endcase
    end
    if (!th.is_apb) env.wave_join(th.cu, th.wf);
    done.put();
  endtask

  task run();
    semaphore done = new(0);
    foreach (threads[i]) begin
      fork
        automatic rz_tb_case_thread th = threads[i];
        run_thread(th, done);
      join_none
    end
    done.get(threads.size());
  endtask
endclass
