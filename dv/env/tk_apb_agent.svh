// APB4 host driver, monitor and register checks

class tk_apb_transfer;
  bit write;
  apb_addr_t addr;
  logic [31:0] wdata;
  logic [3:0] strb;
  logic [31:0] rdata;
  bit slverr;
  bit completed;
  int unsigned wait_states;
  longint unsigned end_cycle;

  function string show();
    return $sformatf(
        "%s 0x%03h data 0x%08h strb %b err %0d waits %0d",
        write ? "W" : "R",
        addr,
        write ? wdata : rdata,
        strb,
        slverr,
        wait_states
    );
  endfunction
endclass

class tk_apb_driver;

  virtual tk_apb_if vif;
  tk_scoreboard sb;
  semaphore bus_lock;
  int unsigned gap_max = 3;
  int unsigned timeout_cycles = 400;
  int unsigned completed_count;
  int unsigned abandoned_count;
  int unsigned max_wait_states;

  function new(virtual tk_apb_if vif, tk_scoreboard sb);
    this.vif = vif;
    this.sb  = sb;
    bus_lock = new(1);
  endfunction

  task idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endtask

  // One transfer, with its setup phase at the next falling edge after the gap
  task automatic run(tk_apb_transfer tr, int gap = -1);
    int unsigned waits;
    bit ready;
    bus_lock.get();
    if (gap < 0) gap = $urandom_range(gap_max, 0);
    repeat (gap) @(negedge vif.clk);
    @(negedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= tr.write;
    vif.paddr <= tr.addr;
    vif.pwdata <= tr.write ? tr.wdata : 32'($urandom());
    vif.pstrb <= tr.write ? tr.strb : 4'h0;
    vif.pprot <= 3'($urandom_range(7, 0));
    @(negedge vif.clk);
    vif.penable <= 1'b1;
    tr.completed = 1'b0;
    waits = 0;

    // Sample just after the falling edge, where every response is settled, and complete at the rising edge
    forever begin
      #1ps;
      ready = vif.pready === 1'b1;
      tr.rdata = vif.prdata;
      tr.slverr = vif.pslverr === 1'b1;
      @(posedge vif.clk);
      if (vif.presetn !== 1'b1) break;
      if (ready) begin
        tr.completed = 1'b1;
        break;
      end
      waits++;
      if (waits > timeout_cycles) begin
        sb.check(1'b0, "apb_timeout", tr.show());
        break;
      end
      @(negedge vif.clk);
    end
    tr.wait_states = waits;
    if (waits > max_wait_states && tr.completed) max_wait_states = waits;
    if (tr.completed) completed_count++;
    else abandoned_count++;
    @(negedge vif.clk);
    idle();
    bus_lock.put();
  endtask

endclass

class tk_apb_monitor;

  virtual tk_apb_if vif;
  int unsigned completed_count;
  int unsigned error_count;

  function new(virtual tk_apb_if vif);
    this.vif = vif;
  endfunction

  task run();
    bit done;
    bit error;
    forever begin
      @(negedge vif.clk);
      #1ps;
      done  = vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1;
      error = vif.pslverr === 1'b1;
      @(posedge vif.clk);
      if (done && vif.presetn === 1'b1) begin
        completed_count++;
        if (error) error_count++;
      end
    end
  endtask

endclass

// Register accesses checked against the model
class tk_apb_agent;

  tk_apb_driver driver;
  tk_apb_monitor monitor;
  tk_reg_model model;
  tk_scoreboard sb;
  bit random_strobes = 1'b1;

  function new(virtual tk_apb_if vif, tk_reg_model model, tk_scoreboard sb);
    driver = new(vif, sb);
    monitor = new(vif);
    this.model = model;
    this.sb = sb;
  endfunction

  task automatic write(apb_addr_t addr, logic [31:0] data, logic [3:0] strb = 4'hf,
                       output bit slverr, input int gap = -1);
    tk_apb_transfer tr;
    bit expected_err;
    tr = new();
    tr.write = 1'b1;
    tr.addr = addr;
    tr.wdata = data;
    tr.strb = strb;
    driver.run(tr, gap);
    slverr = tr.slverr;
    if (!tr.completed) return;
    expected_err = model.write(addr, data, strb);
    sb.check(tr.slverr == expected_err, "apb_write_pslverr", $sformatf(
             "%s expected err %0d", tr.show(), expected_err));
    sb.check(tr.rdata == '0, "apb_write_prdata", $sformatf(
             "%s read data 0x%08h", tr.show(), tr.rdata));
  endtask

  task automatic read(apb_addr_t addr, output logic [31:0] data, input int gap = -1);
    tk_apb_transfer tr;
    bit expected_err;
    bit known;
    logic [31:0] expected;
    tr = new();
    tr.write = 1'b0;
    tr.addr = addr;
    tr.strb = 4'h0;
    driver.run(tr, gap);
    data = tr.rdata;
    if (!tr.completed) return;
    expected_err = model.read(addr, expected, known);
    sb.check(tr.slverr == expected_err, "apb_read_pslverr", $sformatf(
             "%s expected err %0d", tr.show(), expected_err));
    if (known || expected_err) begin
      sb.check(tr.rdata === expected, "apb_read_data", $sformatf(
               "%s expected 0x%08h", tr.show(), expected));
    end
  endtask

  // Shadow write of one register, full word
  task automatic write_reg(int unsigned idx, reg_word_t value);
    bit err;
    write(ADDR_CFG_BASE + apb_addr_t'(4 * idx), value, 4'hf, err);
  endtask

  // Commit and wait until the copy is done
  task automatic commit(int unsigned timeout_cycles = 64);
    bit err;
    logic [31:0] status;
    int unsigned polls;
    write(ADDR_COMMIT, 32'h1, 4'hf, err);
    polls = 0;
    do begin
      read(ADDR_STATUS, status);
      polls++;
    end while (status[0] && polls < timeout_cycles);
    sb.check(!status[0], "commit_done", $sformatf("still pending after %0d polls", polls));
  endtask

endclass
