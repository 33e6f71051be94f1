// ============================================================================
// stk_tb_apb.svh
// APB4 driver
// ============================================================================

class stk_tb_apb_op;
  bit                 write;
  int unsigned        addr;
  bit          [31:0] wdata;
  bit          [31:0] rdata;
  bit                 slverr;
  bit                 done;
  longint             setup_cycle;
  longint             cycle;
endclass

class stk_tb_apb;
  stk_tb_clock  clock;
  stk_tb_apb_op queue        [$];
  stk_tb_apb_op current;
  int unsigned  phase;
  stk_apb_req_t req;
  longint       count_access;
  longint       release_cycle;
  bit           wait_reported;
  longint       count_ready_in_reset;
  longint       count_error_outside;

  localparam int RESET_RELEASE_CYCLES = 2;
  int unsigned  wait_states;

  function new(stk_tb_clock clock);
    this.clock = clock;
    req = '0;
    phase = 0;
    count_access = 0;
    wait_states = 0;
    release_cycle = 0;
    wait_reported = 0;
    count_ready_in_reset = 0;
    count_error_outside = 0;
  endfunction

  function void host_reset();
    foreach (queue[i]) queue[i].done = 1;
    if (current != null) current.done = 1;
    queue.delete();
    current = null;
    phase = 0;
    wait_states = 0;
    req = '0;
  endfunction

  function void drive(output stk_apb_req_t req_o);
    case (phase)
      0: begin
        if (queue.size() != 0) begin
          current = queue.pop_front();
          current.setup_cycle = clock.cycle;
          req.psel    = 1;
          req.penable = 0;
          req.pwrite  = current.write;
          req.paddr   = 16'(current.addr);
          req.pwdata  = current.write ? current.wdata : 32'hDEAD_BEEF;
          req.pstrb   = current.write ? 4'hF : 4'h0;
          phase = 1;
        end else begin
          req = '0;
        end
      end
      1: begin
        req.penable = 1;
        phase = 2;
      end
      default: ;
    endcase
    req_o = req;
  endfunction

  // ---- Bus rules outside the transfer ---------------------------------------------
  // Runs in every cycle, in reset too, ahead of sample(). PREADY must be low
  // while the block is in reset, whether or not a transfer is presented, and
  // PSLVERR low in every cycle that is not an access phase. Only the first
  // breach of each rule is reported.

  function void check_bus(longint cycle, bit rst_low, stk_apb_rsp_t rsp);
    bit in_reset;
    in_reset = rst_low || cycle < release_cycle + RESET_RELEASE_CYCLES;
    if (in_reset && rsp.pready) begin
      if (count_ready_in_reset == 0 && rst_low) begin
        stk_tb_log::error("APB: PREADY high while rst_ni is low");
      end else if (count_ready_in_reset == 0) begin
        stk_tb_log::error($sformatf(
                          "APB: PREADY high %0d cycles after rst_ni rose, before the block left reset",
                          cycle - release_cycle
                          ));
      end
      count_ready_in_reset++;
    end
    if (phase != 2 && rsp.pslverr) begin
      if (count_error_outside == 0 && phase == 1) begin
        stk_tb_log::error($sformatf("APB: PSLVERR high in the setup phase of 0x%03h", current.addr));
      end else if (count_error_outside == 0) begin
        stk_tb_log::error("APB: PSLVERR high with no transfer");
      end
      count_error_outside++;
    end
  endfunction

  function void sample (longint cycle, stk_apb_rsp_t rsp);
    if (phase != 2) return;
    // The slave has no wait states once the block is out of reset, two cycles
    // after rst_ni rises. A wait state after that is an error, and the access
    // is extended so that the test can go on.
    if (!rsp.pready) begin
      wait_states++;
      if (cycle > release_cycle + RESET_RELEASE_CYCLES && !wait_reported) begin
        wait_reported = 1;
        stk_tb_log::error($sformatf("APB: PREADY low in the access phase of 0x%03h", current.addr));
      end
      if (wait_states < 1000) return;
    end
    wait_reported = 0;
    if (wait_states != 0) begin
      stk_tb_log::info(
          $sformatf(
          "APB: access to 0x%03h completed after %0d wait states", current.addr, wait_states));
    end
    wait_states = 0;
    current.rdata = rsp.prdata;
    current.slverr = rsp.pslverr;
    current.cycle = cycle;
    current.done = 1;
    count_access++;
    phase = 0;
    req.psel = 0;
    req.penable = 0;
  endfunction

  task access (stk_tb_apb_op op);
    queue.push_back(op);
    while (!op.done) @(clock.tick);
  endtask

  task write(int unsigned addr, bit [31:0] data, bit expect_error = 0);
    stk_tb_apb_op op;
    op = new();
    op.write = 1;
    op.addr = addr;
    op.wdata = data;
    access (op);
    if (op.slverr != expect_error) begin
      stk_tb_log::error($sformatf(
                        "APB write 0x%03h = 0x%08h: PSLVERR %0d, expected %0d",
                        addr,
                        data,
                        op.slverr,
                        expect_error
                        ));
    end
  endtask

  task read(int unsigned addr, output bit [31:0] data, input bit expect_error = 0);
    stk_tb_apb_op op;
    op = new();
    op.write = 0;
    op.addr = addr;
    access (op);
    data = op.rdata;
    if (op.slverr != expect_error) begin
      stk_tb_log::error(
          $sformatf("APB read 0x%03h: PSLVERR %0d, expected %0d", addr, op.slverr, expect_error));
    end
  endtask

  // A read returns the register as it stood in its setup phase, so that is
  // the cycle given back, one before the access phase that carries PRDATA.
  task read_at(int unsigned addr, output bit [31:0] data, output longint cycle);
    stk_tb_apb_op op;
    op = new();
    op.addr = addr;
    access (op);
    data  = op.rdata;
    cycle = op.setup_cycle;
    if (op.slverr) stk_tb_log::error($sformatf("APB read 0x%03h: PSLVERR", addr));
  endtask

  task expect_read(int unsigned addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      stk_tb_log::error($sformatf(
                        "%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h",
                        what,
                        addr,
                        data,
                        expected,
                        mask
                        ));
    end
  endtask
endclass
