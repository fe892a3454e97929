// AXI4 memory: one sparse byte memory behind every port
typedef struct {
  bit is_write;
  int port;
  longint unsigned addr;
  longint cycle;
} rz_tb_axi_err_t;

class rz_tb_rd;
  int id;
  longint unsigned line;
  bit [511:0] data;
  bit [1:0] resp[2];
  longint due;
  int beat;
endclass

class rz_tb_wr;
  int id;
  longint unsigned line;
  bit [511:0] data;
  bit [63:0] strb;
  bit [1:0] resp;
  longint due;
endclass

class rz_tb_axi_port;
  int index;

  rz_tb_rd reads[$];
  rz_tb_rd r_cur;
  bit rd_busy[128];

  longint unsigned aw_line[$];
  int aw_id[$];
  rz_tb_wr w_bursts[$];
  bit [255:0] w_data0;
  bit [31:0] w_strb0;
  bit w_second;
  rz_tb_wr writes[$];
  rz_tb_wr b_cur;

  function new(int index);
    this.index = index;
  endfunction

  function void clear();
    reads.delete();
    r_cur = null;
    foreach (rd_busy[i]) rd_busy[i] = 1'b0;
    aw_line.delete();
    aw_id.delete();
    w_bursts.delete();
    w_second = 1'b0;
    writes.delete();
    b_cur = null;
  endfunction
endclass

class rz_tb_mem;
  virtual rz_tb_if vif;

  bit [511:0] lines[longint unsigned];
  bit rd_poison[longint unsigned];
  bit wr_poison[longint unsigned];
  int wr_pending[longint unsigned];
  rz_tb_axi_port ports[NumPorts];

  int latency = 200;
  int jitter = 24;
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int ar_ready_pct = 70;
  int r_stall_pct = 25;
  int b_stall_pct = 25;

  // AWREADY held low for the first aw_hold cycles of every aw_period
  int aw_hold = 0;
  int aw_period = 1;

  bit trace;
  longint reads_done;
  longint writes_accepted;

  // Per-line AXI counts, taken at the AR and AW handshakes
  int line_reads[longint unsigned];
  int line_writes[longint unsigned];
  rz_tb_axi_err_t errors[$];

  function new(virtual rz_tb_if vif);
    this.vif = vif;
    foreach (ports[p]) ports[p] = new(p);
  endfunction

  function void set_backpressure(int ready_pct, int stall_pct);
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    ar_ready_pct = ready_pct;
    r_stall_pct = stall_pct;
    b_stall_pct = stall_pct;
  endfunction

  // Contents
  function void init_line(longint unsigned line, bit [511:0] data);
    lines[line] = data;
    rz_ref_mem_init(ref_line_addr(line), data);
  endfunction

  function void touch(longint unsigned addr);
    longint unsigned line = line_of(addr);
    if (!lines.exists(line)) init_line(line, rng_line());
  endfunction

  function void set_word(longint unsigned addr, longint unsigned value, int bytes);
    longint unsigned line = line_of(addr);
    bit [511:0] data;
    int offset = int'(addr & 64'h3F);
    data = lines.exists(line) ? lines[line] : rng_line();
    for (int i = 0; i < bytes && offset + i < 64; i++) data[8*(offset+i)+:8] = value[8*i+:8];
    init_line(line, data);
  endfunction

  function void poison_read(longint unsigned addr);
    longint unsigned line = line_of(addr);
    touch(addr);
    rd_poison[line] = 1'b1;
    rz_ref_poison_line(ref_line_addr(line));
  endfunction

  function int reads_of(longint unsigned addr);
    longint unsigned line = line_of(addr);
    return line_reads.exists(line) ? line_reads[line] : 0;
  endfunction

  function int writes_of(longint unsigned addr);
    longint unsigned line = line_of(addr);
    return line_writes.exists(line) ? line_writes[line] : 0;
  endfunction

  function void poison_write(longint unsigned addr);
    touch(addr);
    wr_poison[line_of(addr)] = 1'b1;
  endfunction

  // After a block reset the memory system starts again with new contents
  function void reinit();
    longint unsigned keys[$];
    foreach (ports[p]) ports[p].clear();
    wr_pending.delete();
    line_reads.delete();
    line_writes.delete();
    rd_poison.delete();
    wr_poison.delete();
    foreach (lines[line]) keys.push_back(line);
    foreach (keys[i]) init_line(keys[i], rng_line());
  endfunction

  function bit [1:0] error_code();
    return rng_pct(50) ? AxiRespSlverr : AxiRespDecerr;
  endfunction

  // Phase A
  function void drive(longint cycle, bit in_reset);
    foreach (ports[p]) begin
      rz_tb_axi_port port = ports[p];
      rz_axi_rsp_t rsp = vif.axi_rsp[p];

      rsp.aw_ready = rng_pct(aw_ready_pct) && (cycle % aw_period) >= aw_hold;
      rsp.w_ready = rng_pct(w_ready_pct);
      rsp.ar_ready = rng_pct(ar_ready_pct);

      if (in_reset) begin
        rsp.r_valid = 1'b0;
        rsp.b_valid = 1'b0;
        vif.axi_rsp[p] = rsp;
        continue;
      end

      // R: any due read, so beats of different IDs interleave
      if (port.r_cur == null) begin
        rz_tb_rd due[$];
        foreach (port.reads[i]) if (port.reads[i].due <= cycle) due.push_back(port.reads[i]);
        if (due.size() != 0 && !rng_pct(r_stall_pct)) begin
          rz_tb_rd rd = due[rng_below(due.size())];
          port.r_cur = rd;
          rsp.r_valid = 1'b1;
          rsp.r.id = AxiIdW'(rd.id);
          rsp.r.data = rd.data[256*rd.beat+:256];
          rsp.r.resp = rd.resp[rd.beat];
          rsp.r.last = (rd.beat == 1);
        end else begin
          rsp.r_valid = 1'b0;
          rsp.r.data = {rng64(), rng64(), rng64(), rng64()};
        end
      end

      // B: in order per ID
      if (port.b_cur == null) begin
        rz_tb_wr due[$];
        bit seen[int];
        foreach (port.writes[i]) begin
          if (seen.exists(port.writes[i].id)) continue;
          seen[port.writes[i].id] = 1'b1;
          if (port.writes[i].due <= cycle) due.push_back(port.writes[i]);
        end
        if (due.size() != 0 && !rng_pct(b_stall_pct)) begin
          rz_tb_wr wr = due[rng_below(due.size())];
          port.b_cur = wr;
          rsp.b_valid = 1'b1;
          rsp.b.id = AxiIdW'(wr.id);
          rsp.b.resp = wr.resp;
        end else begin
          rsp.b_valid = 1'b0;
        end
      end

      vif.axi_rsp[p] = rsp;
    end
  endfunction

  // Phase B: handshakes at the coming rising edge
  function void sample(longint cycle, bit in_reset);
    if (in_reset) return;
    foreach (ports[p]) begin
      rz_tb_axi_port port = ports[p];
      rz_axi_req_t req = vif.axi_req[p];
      rz_axi_rsp_t rsp = vif.axi_rsp[p];

      // AW
      if (req.aw_valid && rsp.aw_ready) begin
        longint unsigned line = line_of(req.aw.addr);
        if (!lines.exists(line))
          tb_error($sformatf("port %0d: write-back of line 0x%010h that no request touched", p,
                             req.aw.addr));
        if (trace) tb_note($sformatf("port %0d AW 0x%010h id %0d", p, req.aw.addr, req.aw.id));
        port.aw_line.push_back(line);
        port.aw_id.push_back(int'(req.aw.id));
        line_writes[line] = line_writes.exists(line) ? line_writes[line] + 1 : 1;
        if (wr_pending.exists(line)) wr_pending[line]++;
        else wr_pending[line] = 1;
        writes_accepted++;
      end

      // W
      if (req.w_valid && rsp.w_ready) begin
        if (!port.w_second) begin
          port.w_data0 = req.w.data;
          port.w_strb0 = req.w.strb;
          port.w_second = 1'b1;
        end else begin
          rz_tb_wr wr = new();
          wr.data = {req.w.data, port.w_data0};
          wr.strb = {req.w.strb, port.w_strb0};
          port.w_bursts.push_back(wr);
          port.w_second = 1'b0;
        end
      end

      while (port.aw_line.size() != 0 && port.w_bursts.size() != 0) begin
        rz_tb_wr wr = port.w_bursts.pop_front();
        wr.line = port.aw_line.pop_front();
        wr.id = port.aw_id.pop_front();
        wr.due = cycle + latency + rng_below(jitter + 1);
        wr.resp = wr_poison.exists(wr.line) ? error_code() : AxiRespOkay;
        port.writes.push_back(wr);
      end

      // AR
      if (req.ar_valid && rsp.ar_ready) begin
        rz_tb_rd rd = new();
        rd.id = int'(req.ar.id);
        rd.line = line_of(req.ar.addr);
        if (port.rd_busy[rd.id])
          tb_error($sformatf("port %0d: ARID %0d reused while outstanding", p, rd.id));
        if (wr_pending.exists(rd.line) && wr_pending[rd.line] > 0)
          tb_error($sformatf("port %0d: read of line 0x%010h while its write-back waits for B", p,
                             req.ar.addr));
        if (!lines.exists(rd.line)) begin
          tb_error($sformatf("port %0d: read of line 0x%010h that no request touched", p,
                             req.ar.addr));
          lines[rd.line] = rng_line();
        end
        rd.data = lines[rd.line];
        rd.resp[0] = AxiRespOkay;
        rd.resp[1] = AxiRespOkay;
        if (rd_poison.exists(rd.line)) begin
          case (rng_below(4))
            0: rd.resp[0] = error_code();
            1: rd.resp[1] = error_code();
            default: begin
              rd.resp[0] = error_code();
              rd.resp[1] = error_code();
            end
          endcase
        end
        rd.due = cycle + latency + rng_below(jitter + 1);
        if (trace) tb_note($sformatf("port %0d AR 0x%010h id %0d", p, req.ar.addr, req.ar.id));
        port.reads.push_back(rd);
        port.rd_busy[rd.id] = 1'b1;
        line_reads[rd.line] = line_reads.exists(rd.line) ? line_reads[rd.line] + 1 : 1;
      end

      // R
      if (port.r_cur != null && req.r_ready) begin
        rz_tb_rd rd = port.r_cur;
        port.r_cur = null;
        rd.beat++;
        if (rd.beat == 2) begin
          foreach (port.reads[i]) begin
            if (port.reads[i] == rd) begin
              port.reads.delete(i);
              break;
            end
          end
          port.rd_busy[rd.id] = 1'b0;
          reads_done++;
          if (rd.resp[0] != AxiRespOkay || rd.resp[1] != AxiRespOkay)
            errors.push_back('{is_write: 1'b0, port: p, addr: rd.line << 6, cycle: cycle});
        end
      end

      // B, and the write lands
      if (port.b_cur != null && req.b_ready) begin
        rz_tb_wr wr = port.b_cur;
        bit [511:0] data = lines.exists(wr.line) ? lines[wr.line] : '0;
        port.b_cur = null;
        for (int i = 0; i < 64; i++) if (wr.strb[i]) data[8*i+:8] = wr.data[8*i+:8];
        if (trace)
          tb_note($sformatf("port %0d B 0x%010h strb %016h resp %0d", p, wr.line << 6, wr.strb,
                            wr.resp));
        lines[wr.line] = data;
        if (wr_pending.exists(wr.line)) wr_pending[wr.line]--;
        if (wr.resp != AxiRespOkay)
          errors.push_back('{is_write: 1'b1, port: p, addr: wr.line << 6, cycle: cycle});
        foreach (port.writes[i]) begin
          if (port.writes[i] == wr) begin
            port.writes.delete(i);
            break;
          end
        end
      end
    end
  endfunction
endclass
