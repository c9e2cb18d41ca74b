// Port-side BFMs: the MAC of each egress port (FIFO of programmable depth drained at a
// programmable rate, one i_eg_credit pulse per cell sent) and the received-pause driver.

class stf_mac_bfm;
  virtual stf_port_if vif;
  int depth[NUM_PORTS];  // cells; more cells than this in the FIFO is a credit violation
  int rate_tokens[NUM_PORTS];  // per-cycle earn; LINE_TOKENS = 25 Gb/s
  int fifo_cost[NUM_PORTS][$];  // wire cost of each queued cell
  int busy[NUM_PORTS];  // wire cost left of the cell being sent
  bit credit_due[NUM_PORTS];
  bit hold_credits[NUM_PORTS];  // stop returning credits (stall test)
  bit check_depth = 1;
  int credits_returned[NUM_PORTS];
  int peak_fill[NUM_PORTS];
  int violations;
  string first_violation;

  function new(virtual stf_port_if vif);
    this.vif = vif;
    foreach (depth[p]) begin
      depth[p] = DEF_CREDIT;
      rate_tokens[p] = LINE_TOKENS;
    end
  endfunction

  // A cell taken at egress for port p
  function void push_cell(int p, int cell_bytes, bit last);
    fifo_cost[p].push_back((cell_bytes + (last ? WIRE_OVERHEAD : 0)) * BYTE_COST);
    if (fifo_cost[p].size() > peak_fill[p]) peak_fill[p] = fifo_cost[p].size();
    if (check_depth && fifo_cost[p].size() > depth[p]) begin
      violations++;
      if (violations == 1)
        first_violation = $sformatf(
            "port %0d: %0d cells in the MAC FIFO, credits allow %0d",
            p,
            fifo_cost[p].size(),
            depth[p]
        );
    end
  endfunction

  // Drive phase: one pulse per cell that started on the wire last cycle
  function void drive();
    logic [NUM_PORTS-1:0] c;
    c = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      c[p] = credit_due[p];
      if (credit_due[p]) credits_returned[p]++;
      credit_due[p] = 0;
      // Transmit: a cell leaves the FIFO when the previous one is on the wire
      if (busy[p] > 0) busy[p] -= rate_tokens[p];
      if (busy[p] <= 0 && fifo_cost[p].size() > 0 && !hold_credits[p]) begin
        busy[p] += fifo_cost[p].pop_front();
        credit_due[p] = 1;
      end
      if (busy[p] < 0 && fifo_cost[p].size() == 0) busy[p] = 0;
    end
    vif.eg_credit = c;
  endfunction

  // Reset of the block resets the MACs too: cells held are dropped, credits not returned
  function void reset();
    foreach (fifo_cost[p]) begin
      fifo_cost[p].delete();
      busy[p] = 0;
      credit_due[p] = 0;
    end
    vif.eg_credit = '0;
  endfunction

  function bit idle();
    foreach (fifo_cost[p]) if (fifo_cost[p].size() > 0 || credit_due[p]) return 0;
    return 1;
  endfunction
endclass

// Received pause state per port and TC: held levels, or toggling with a period
class stf_pause_driver;
  virtual stf_port_if vif;
  logic [NUM_PORTS-1:0][NUM_TC-1:0] level;
  int toggle_period[NUM_PORTS][NUM_TC];  // 0: hold the level
  int toggle_count[NUM_PORTS][NUM_TC];

  function new(virtual stf_port_if vif);
    this.vif = vif;
    level = '0;
  endfunction

  function void set(int port, int tc, bit on);
    level[port][tc] = on;
    toggle_period[port][tc] = 0;
  endfunction

  function void toggle(int port, int tc, int period);
    toggle_period[port][tc] = period;
    toggle_count[port][tc]  = 0;
  endfunction

  function void drive();
    for (int p = 0; p < NUM_PORTS; p++)
    for (int g = 0; g < NUM_TC; g++)
    if (toggle_period[p][g] > 0 && ++toggle_count[p][g] >= toggle_period[p][g]) begin
      toggle_count[p][g] = 0;
      level[p][g] = !level[p][g];
    end
    vif.pfc_pause = level;
  endfunction

  function void reset();
    level = '0;
    foreach (toggle_period[p, g]) toggle_period[p][g] = 0;
    vif.pfc_pause = '0;
  endfunction
endclass

class stf_apb_driver;
  virtual stf_apb_if vif;
  int timeout = 4096;  // access cycles; a statistics access waits for its counter's slot

  function new(virtual stf_apb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // One transfer: setup phase, access phase until PREADY, then idle
  task automatic transfer(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                          output bit [31:0] rdata, output bit slverr, output bit ok);
    int waits = 0;
    @(negedge vif.clk);
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = '0;
    @(negedge vif.clk);
    vif.penable = 1;
    ok = 1;
    forever begin
      #1;
      if (vif.pready === 1'b1) break;
      if (++waits > timeout) begin
        ok = 0;
        break;
      end
      @(negedge vif.clk);
    end
    rdata  = vif.prdata;
    slverr = (vif.pslverr === 1'b1);
    @(negedge vif.clk);
    idle();
  endtask
endclass
