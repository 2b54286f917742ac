// ============================================================================
// kay_tree_host.svh
// Host model of one engine in the tree
// ============================================================================

// ----------------------------------------------------------------------------
// Group context of one engine
// ----------------------------------------------------------------------------

class tree_group;
  int        engine;
  int        gid;
  int        role                      = `KAY_ROLE_ROOT;
  bit [63:0] members;
  bit [63:0] children;
  bit [63:0] port_mask    [MAX_PORTS];
  int        in_fmt                    = `KAY_FMT_E4M3;
  int        out_fmt                   = `KAY_FMT_E4M3;
  int        reduce                    = `KAY_REDUCE_SUM;
  bit        exact;
  int        in_scale;
  int        out_scale;
  int        quota                     = 1;
  int        parent_port;
  int        parent2_port              = -1;  // -1 where no second link is wired
  bit        parent2_en;
  int        alt_port     [MAX_PORTS];
  bit        alt_en       [MAX_PORTS];
  int        uplink_rank;
  int        uplink_group;
  int        epoch;
  int        timeout                   = 3000;
  int        ptimeout                  = 5000;
  int        retries                   = 3;
  int        retry_delay               = 200;
  int        base;

  function new();
    foreach (alt_port[port]) alt_port[port] = -1;
  endfunction

  function bit [31:0] cfg0();
    bit [31:0] value = '0;
    value[1:0]   = 2'(role);
    value[3:2]   = 2'(in_fmt);
    value[5:4]   = 2'(out_fmt);
    value[14:8]  = 7'(in_scale);
    value[22:16] = 7'(out_scale);
    value[30:24] = 7'(quota);
    return value;
  endfunction

  // Bit 2 of each format sits beside the operator
  function bit [31:0] cfg2();
    return {25'd0, exact, 1'(out_fmt >> 2), 1'(in_fmt >> 2), 2'd0, 2'(reduce)};
  endfunction

  // Operator and exact flag as the reduce field of a header
  function int reduce_code();
    return {29'd0, exact, 2'(reduce)};
  endfunction

  function bit [31:0] cfg1();
    bit [2:0] second = parent2_en ? 3'(parent2_port) : 3'd0;
    return {
      8'(epoch), 8'(uplink_group), 2'b0, 6'(uplink_rank), parent2_en, second, 1'b0, 3'(parent_port)
    };
  endfunction

  function bit [31:0] alt_ports();
    bit [31:0] value = '0;
    for (int port = 0; port < MAX_PORTS; port++)
    if (alt_en[port]) value[4*port+:4] = {1'b1, 3'(alt_port[port])};
    return value;
  endfunction

  function bit second_links();
    return parent2_en || alt_ports() != 0;
  endfunction

  // Port p whose second port is the given one, or -1
  function int alt_of(int port);
    for (int other = 0; other < MAX_PORTS; other++)
    if (alt_port[other] == port && port >= 0) return other;
    return -1;
  endfunction

  function void attach(int rank, int port);
    members[rank] = 1'b1;
    port_mask[port][rank] = 1'b1;
  endfunction
endclass

// ----------------------------------------------------------------------------
// AXI4-Lite accesses
// ----------------------------------------------------------------------------

class tree_host;
  int                 engine;
  virtual kay_axil_if vif;
  tree_env            env;
  bit                 locked;
  int                 limit          = 2000;

  // ALT_PORTS and the link_toggle enable are written only once a group with
  // second links is loaded, so other trees see the release 1.4 accesses
  bit                 links_written;

  function new(int engine, virtual kay_axil_if vif, tree_env env);
    this.engine = engine;
    this.vif = vif;
    this.env = env;
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.wstrb   <= 4'hF;
  endfunction

  task automatic acquire();
    while (locked) @(posedge vif.clk);
    locked = 1;
  endtask

  task automatic write(bit [15:0] address, bit [31:0] data);
    bit address_done = 0;
    bit data_done = 0;
    int cycles = 0;
    acquire();
    vif.awaddr  <= address;
    vif.awvalid <= 1'b1;
    vif.wdata   <= data;
    vif.wvalid  <= 1'b1;
    while (!(address_done && data_done)) begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        address_done = 1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        data_done = 1;
        vif.wvalid <= 1'b0;
      end
      if (++cycles > limit) begin
        env.fail($sformatf("engine %0d: write to %04h not taken", engine, address));
        break;
      end
    end
    vif.bready <= 1'b1;
    cycles = 0;
    do begin
      @(posedge vif.clk);
      if (++cycles > limit) begin
        env.fail($sformatf("engine %0d: write to %04h has no response", engine, address));
        break;
      end
    end while (!vif.bvalid);
    if (vif.bresp != 2'b00)
      env.fail($sformatf("engine %0d: write to %04h answered %0d", engine, address, vif.bresp));
    vif.bready <= 1'b0;
    locked = 0;
  endtask

  task automatic read(bit [15:0] address, output bit [31:0] data);
    int cycles = 0;
    acquire();
    vif.araddr  <= address;
    vif.arvalid <= 1'b1;
    do begin
      @(posedge vif.clk);
      if (++cycles > limit) begin
        env.fail($sformatf("engine %0d: read of %04h not taken", engine, address));
        break;
      end
    end while (!vif.arready);
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b1;
    cycles = 0;
    do begin
      @(posedge vif.clk);
      if (++cycles > limit) begin
        env.fail($sformatf("engine %0d: read of %04h has no response", engine, address));
        break;
      end
    end while (!vif.rvalid);
    data = vif.rdata;
    if (vif.rresp != 2'b00)
      env.fail($sformatf("engine %0d: read of %04h answered %0d", engine, address, vif.rresp));
    vif.rready <= 1'b0;
    locked = 0;
  endtask

  // --------------------------------------------------------------------------
  // Commands and counters
  // --------------------------------------------------------------------------

  task automatic command(int code, int gid, output bit [31:0] status, input bit [19:0] fields = 0);
    int polls = 0;
    write(`KAY_REG_CMD, {4'(code), fields, 8'(gid)});
    do begin
      read(`KAY_REG_CMD_STATUS, status);
      if (++polls > 200) begin
        env.fail($sformatf("engine %0d: command %0d still busy", engine, code));
        break;
      end
    end while (status[0]);
  endtask

  task automatic load(tree_group group);
    bit [31:0] status;
    write(`KAY_REG_MEMBER_LO, group.members[31:0]);
    write(`KAY_REG_MEMBER_HI, group.members[63:32]);
    write(`KAY_REG_CHILD_LO, group.children[31:0]);
    write(`KAY_REG_CHILD_HI, group.children[63:32]);
    write(`KAY_REG_CFG0, group.cfg0());
    write(`KAY_REG_CFG1, group.cfg1());
    write(`KAY_REG_TIMEOUT, group.timeout);
    write(`KAY_REG_PTIMEOUT, {4'd0, 4'(group.retries), 24'(group.ptimeout)});
    write(`KAY_REG_BASE_CHUNK, group.base);
    write(`KAY_REG_RETRY, group.retry_delay);
    write(`KAY_REG_CFG2, group.cfg2());
    for (int port = 0; port < env.ports; port++) begin
      write(`KAY_REG_PORT_MASK + 8 * port, group.port_mask[port][31:0]);
      write(`KAY_REG_PORT_MASK + 8 * port + 4, group.port_mask[port][63:32]);
    end
    links_written |= group.second_links();
    if (links_written) write(`KAY_REG_ALT_PORTS, group.alt_ports());
    write(`KAY_REG_INT_ENABLE, links_written ? 32'h7F : 32'h3F);
    command(`KAY_CMD_LOAD, group.gid, status);
    if (!status[1]) env.loaded(engine);
    if (status[1] || !status[2])
      env.fail($sformatf(
               "engine %0d: LOAD of group %0d ended with CMD_STATUS %0h", engine, group.gid, status
               ));
  endtask

  task automatic teardown(int gid);
    bit [31:0] status;
    command(`KAY_CMD_TEARDOWN, gid, status);
    if (status[1] || !status[2])
      env.fail($sformatf(
               "engine %0d: TEARDOWN of group %0d ended with CMD_STATUS %0h", engine, gid, status));
  endtask

  task automatic group_status(int gid, output int status);
    bit [31:0] value;
    write(`KAY_REG_GROUP_SEL, gid);
    read(`KAY_REG_GROUP_STATE, value);
    status = value[1:0];
  endtask

  task automatic wait_free(int gid, int cycles);
    int status;
    longint start = cycle;
    do begin
      group_status(gid, status);
      if (cycle - start > cycles) begin
        env.fail(
            $sformatf(
            "engine %0d: group %0d still in state %0d after %0d cycles", engine, gid, status, cycles
            ));
        return;
      end
      repeat (50) @(posedge vif.clk);
    end while (status != `KAY_GSTAT_FREE);
  endtask

  task automatic counter(int port, int index, output int value);
    bit [31:0] data;
    read(`KAY_REG_PORT_CNT + 16'h40 * port + 4 * index, data);
    value = data;
  endtask

  task automatic counter2(int port, int index, output int value);
    bit [31:0] data;
    read(`KAY_REG_PORT_CNT2 + 16'h40 * port + 4 * index, data);
    value = data;
  endtask

  task automatic group_counter(int gid, int index, output int value);
    bit [31:0] data;
    read(`KAY_REG_GROUP_CNT + 16'h20 * gid + 4 * index, data);
    value = data;
  endtask

  task automatic group_record(int gid, output bit [31:0] value);
    write(`KAY_REG_GROUP_SEL, gid);
    read(`KAY_REG_GROUP_REC, value);
  endtask

  // --------------------------------------------------------------------------
  // Second links
  // --------------------------------------------------------------------------

  task automatic group_link(int gid, output bit [31:0] value);
    write(`KAY_REG_GROUP_SEL, gid);
    read(`KAY_REG_GROUP_LINK, value);
  endtask

  task automatic group_toggles(int gid, output int value);
    bit [31:0] data;
    write(`KAY_REG_GROUP_SEL, gid);
    read(`KAY_REG_GROUP_TOGGLES, data);
    value = data;
  endtask

  // LINK command; the status is left for the caller to judge
  task automatic link(int gid, bit uplink, output bit [31:0] status);
    command(`KAY_CMD_LINK, gid, status, 20'(uplink) << (`KAY_CMD_LINK_VALUE - 8));
  endtask

  task automatic interrupts(output bit [31:0] value);
    read(`KAY_REG_INT_STATUS, value);
  endtask

  task automatic clear_interrupts(bit [31:0] causes);
    write(`KAY_REG_INT_STATUS, causes);
  endtask
endclass
