// ============================================================================
// kay_tb_host.svh
// Host model on the AXI4-Lite port
// ============================================================================

class kay_host;
  virtual kay_axil_if vif;
  kay_env             env;
  bit                 locked;

  // Random write strobes and response stalls
  bit                 random_strobe;
  int                 response_stall_max = 2;
  int                 access_limit = 2000;

  // For runs against a release 1.0 engine, which has no CFG2: SLVERR on the
  // CFG2 write of a sum group is taken
  bit                 cfg2_absent = $test$plusargs("CFG2_ABSENT");

  function new(virtual kay_axil_if vif, kay_env env);
    this.vif = vif;
    this.env = env;
  endfunction

  // One access at a time on the port
  task automatic acquire();
    while (locked) @(posedge vif.clk);
    locked = 1;
  endtask

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.wstrb   <= 4'hF;
  endfunction

  // --------------------------------------------------------------------------
  // Accesses
  // --------------------------------------------------------------------------

  task automatic write(bit [15:0] address, bit [31:0] data, output bit [1:0] response);
    bit address_done = 0;
    bit data_done = 0;
    int cycles = 0;
    acquire();
    vif.awaddr  <= address;
    vif.awvalid <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= random_strobe ? 4'($urandom()) : 4'hF;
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
      if (++cycles > access_limit) begin
        env.fail($sformatf("write to %04h not taken after %0d cycles", address, access_limit));
        break;
      end
    end
    repeat ($urandom_range(response_stall_max, 0)) @(posedge vif.clk);
    vif.bready <= 1'b1;
    cycles = 0;
    do begin
      @(posedge vif.clk);
      if (++cycles > access_limit) begin
        env.fail($sformatf("write to %04h has no response after %0d cycles", address, access_limit));
        break;
      end
    end while (!vif.bvalid);
    response = vif.bresp;
    vif.bready <= 1'b0;
    locked = 0;
  endtask

  task automatic read(bit [15:0] address, output bit [31:0] data, output bit [1:0] response);
    int cycles = 0;
    acquire();
    vif.araddr  <= address;
    vif.arvalid <= 1'b1;
    do begin
      @(posedge vif.clk);
      if (++cycles > access_limit) begin
        env.fail($sformatf("read of %04h not taken after %0d cycles", address, access_limit));
        break;
      end
    end while (!vif.arready);
    vif.arvalid <= 1'b0;
    repeat ($urandom_range(response_stall_max, 0)) @(posedge vif.clk);
    vif.rready <= 1'b1;
    cycles = 0;
    do begin
      @(posedge vif.clk);
      if (++cycles > access_limit) begin
        env.fail($sformatf("read of %04h has no response after %0d cycles", address, access_limit));
        break;
      end
    end while (!vif.rvalid);
    data = vif.rdata;
    response = vif.rresp;
    vif.rready <= 1'b0;
    locked = 0;
  endtask

  task automatic write_ok(bit [15:0] address, bit [31:0] data);
    bit [1:0] response;
    write(address, data, response);
    if (response != 2'b00) env.fail($sformatf("write to %04h answered %0d", address, response));
  endtask

  task automatic read_ok(bit [15:0] address, output bit [31:0] data);
    bit [1:0] response;
    read(address, data, response);
    if (response != 2'b00) env.fail($sformatf("read of %04h answered %0d", address, response));
  endtask

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------

  // Returns CMD_STATUS once busy has cleared
  task automatic command(int code, int group, output bit [31:0] status);
    int polls = 0;
    write_ok(`KAY_REG_CMD, {4'(code), 20'd0, 8'(group)});
    do begin
      read_ok(`KAY_REG_CMD_STATUS, status);
      if (++polls > 200) begin
        env.fail($sformatf("command %0d for group %0d still busy after %0d polls", code, group, polls));
        break;
      end
    end while (status[0]);
  endtask

  task automatic stage(kay_group_cfg cfg);
    write_ok(`KAY_REG_MEMBER_LO, cfg.members[31:0]);
    write_ok(`KAY_REG_MEMBER_HI, cfg.members[63:32]);
    write_ok(`KAY_REG_CHILD_LO, 0);
    write_ok(`KAY_REG_CHILD_HI, 0);
    write_ok(`KAY_REG_CFG0, cfg.cfg0());
    write_cfg2(cfg.cfg2());
    write_ok(`KAY_REG_CFG1, cfg.epoch << 24);
    write_ok(`KAY_REG_TIMEOUT, cfg.timeout);
    write_ok(`KAY_REG_PTIMEOUT, 0);
    write_ok(`KAY_REG_BASE_CHUNK, cfg.base);
    for (int port = 0; port < env.ports; port++) begin
      write_ok(`KAY_REG_PORT_MASK + 8 * port, cfg.port_mask[port][31:0]);
      write_ok(`KAY_REG_PORT_MASK + 8 * port + 4, cfg.port_mask[port][63:32]);
    end
  endtask

  task automatic write_cfg2(bit [31:0] value);
    bit [1:0] response;
    write(`KAY_REG_CFG2, value, response);
    if (response != 2'b00 && !(cfg2_absent && value == 0 && response == 2'b10))
      env.fail($sformatf("write of %0h to CFG2 answered %0d", value, response));
  endtask

  task automatic load(kay_group_cfg cfg);
    bit [31:0] status;
    longint write_time;
    stage(cfg);
    write_time = now;
    command(`KAY_CMD_LOAD, cfg.gid, status);
    if (status[1] || !status[2])
      env.fail($sformatf("LOAD of group %0d ended with CMD_STATUS %0h", cfg.gid, status));
    else env.model.load(cfg.gid, cfg.model_context(), write_time);
  endtask

  // The model learns of the teardown at the command write, since draining
  // NACKs can leave before CMD_STATUS is read back
  task automatic teardown(int group);
    bit [31:0] status;
    env.model.teardown(group, now);
    command(`KAY_CMD_TEARDOWN, group, status);
    env.model.settled(group);
    if (status[1] || !status[2])
      env.fail($sformatf("TEARDOWN of group %0d ended with CMD_STATUS %0h", group, status));
  endtask

  task automatic group_state(int group, output int status, output int generation);
    bit [31:0] value;
    write_ok(`KAY_REG_GROUP_SEL, group);
    read_ok(`KAY_REG_GROUP_STATE, value);
    status = value[1:0];
    generation = value[15:8];
  endtask

  // Poll until a draining group is free, then wait for its status packets
  task automatic wait_free(int group, int limit, bit status_packets = 1);
    int status;
    int generation;
    longint start = now;
    do begin
      group_state(group, status, generation);
      if (now - start > limit) begin
        env.fail($sformatf("group %0d still in state %0d %0d cycles after teardown", group, status, limit));
        return;
      end
    end while (status != STATUS_FREE);
    env.model.freed(group);
    if (status_packets) wait_status(group, 3000);
  endtask

  task automatic wait_status(int group, int limit);
    kay_model_group record = env.model.groups[group];
    longint start = now;
    while (record.ctx != null && record.status_seen.size() < record.ctx.member_count()) begin
      @(posedge vif.clk);
      if (now - start > limit) begin
        string ranks = "";
        foreach (record.status_seen[rank]) ranks = {ranks, $sformatf(" %0d", rank)};
        env.fail($sformatf("group %0d: %0d of %0d status packets %0d cycles after it was seen free, ranks%s", group,
                           record.status_seen.size(), record.ctx.member_count(), limit, ranks));
        return;
      end
    end
  endtask

  task automatic read_counters2(int port, output int counters[COUNTERS]);
    bit [31:0] value;
    for (int index = 0; index < COUNTERS; index++) begin
      read_ok(`KAY_REG_PORT_CNT2 + 16'h40 * port + 4 * index, value);
      counters[index] = value;
    end
  endtask

  task automatic read_group_counters(int group, output int counters[GROUP_COUNTERS]);
    bit [31:0] value;
    for (int index = 0; index < GROUP_COUNTERS; index++) begin
      read_ok(`KAY_REG_GROUP_CNT + 16'h20 * group + 4 * index, value);
      counters[index] = value;
    end
  endtask

  task automatic read_record(int group, output bit [31:0] flags, output bit [31:0] done, output bit [31:0] aborted);
    write_ok(`KAY_REG_GROUP_SEL, group);
    read_ok(`KAY_REG_GROUP_REC, flags);
    read_ok(`KAY_REG_GROUP_DONE, done);
    read_ok(`KAY_REG_GROUP_ABRT, aborted);
  endtask

  task automatic read_counters(int port, output int counters[COUNTERS]);
    bit [31:0] value;
    for (int index = 0; index < COUNTERS; index++) begin
      read_ok(`KAY_REG_PORT_CNT + 16'h40 * port + 4 * index, value);
      counters[index] = value;
      if (value > 0 && index >= `KAY_RSN_ERRORED && index <= `KAY_RSN_DRAINING) env.sb.cover_drops.sample(port, index);
    end
  endtask
endclass
