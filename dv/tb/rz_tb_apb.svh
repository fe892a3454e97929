// APB4 master
class rz_tb_apb;
  virtual rz_tb_if vif;
  bit check_wait_states = 1'b1;
  // Take the response 1 ps before the rising edge, as a master's flops would,
  // rather than 1 ns after the falling edge
  bit sample_at_edge;
  int transfers;
  longint done_cycle;
  int last_waits;

  function new(virtual rz_tb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    rz_apb_req_t req = '0;
    if (!tb_clean_fields) begin
      req.paddr = ApbAddrW'(rng64());
      req.pwdata = 32'(rng64());
    end
    vif.apb_req = req;
  endfunction

  task automatic settle();
    if (sample_at_edge) #(real'(ClkPeriod) / 2.0 - 0.001);
    else #1;
  endtask

  // Setup phase at the next rising edge, access phase after it
  task automatic xfer(bit write, int unsigned addr, bit [31:0] wdata, bit [3:0] strb,
                      bit [2:0] prot, output bit [31:0] rdata, output bit slverr);
    rz_apb_req_t req;
    int waits = 0;

    @(negedge vif.clk);
    req = '0;
    req.psel = 1'b1;
    req.pwrite = write;
    req.paddr = ApbAddrW'(addr);
    req.pwdata = write ? wdata : 32'(rng64());
    req.pstrb = write ? strb : 4'h0;
    req.pprot = prot;
    vif.apb_req = req;

    @(negedge vif.clk);
    req.penable = 1'b1;
    vif.apb_req = req;
    settle();
    while (!vif.apb_rsp.pready) begin
      waits++;
      if (waits > 64) begin
        tb_error($sformatf("APB: no PREADY for 0x%03h", addr));
        break;
      end
      @(negedge vif.clk);
      settle();
    end
    if (waits != 0 && check_wait_states)
      tb_error($sformatf("APB: %0d wait states at 0x%03h", waits, addr));
    rdata = vif.apb_rsp.prdata;
    slverr = vif.apb_rsp.pslverr;
    transfers++;
    done_cycle = tb_cycle;
    last_waits = waits;

    @(negedge vif.clk);
    idle();
  endtask

  task automatic write(int unsigned addr, bit [31:0] data, output bit slverr,
                       input bit [3:0] strb = 4'hF, input bit [2:0] prot = 3'b001);
    bit [31:0] unused;
    xfer(1'b1, addr, data, strb, prot, unused, slverr);
  endtask

  task automatic read(int unsigned addr, output bit [31:0] data, output bit slverr,
                      input bit [2:0] prot = 3'b001);
    xfer(1'b0, addr, '0, 4'h0, prot, data, slverr);
  endtask
endclass

// Register offsets come from the software header through DPI
function automatic int unsigned reg_offset(string name);
  int offset = rz_tb_reg_offset(name);
  if (offset < 0) begin
    tb_error($sformatf("register %s is not in the register header", name));
    return 12'hFFC;
  end
  return offset;
endfunction

function automatic bit [31:0] reg_field(string name);
  bit [31:0] mask = rz_tb_reg_field(name);
  if (mask == 0) tb_error($sformatf("field %s is not in the register header", name));
  return mask;
endfunction
