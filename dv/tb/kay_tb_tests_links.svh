// ============================================================================
// kay_tb_tests_links.svh
// Second-tree registers, LOAD rules and the LINK command
// ============================================================================

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------
// The contexts use ports 0 to 3 and need a build of 4 to 7 ports, so that
// port numbers at or above PORTS fit the three-bit fields.

class kay_test_links extends kay_test;
  int next_group = 200;

  function new(kay_env env);
    super.new(env);
  endfunction

  // Leaf with members 0 and 1 on port 0, parent port 3, second parent port 2
  function kay_model_links_context leaf();
    kay_model_links_context ctx = new();
    ctx.role = `KAY_ROLE_LEAF;
    place(ctx, 0, 0, 0);
    place(ctx, 1, 0, 0);
    ctx.parent_port = 3;
    ctx.parent2_port = 2;
    ctx.parent2_en = 1;
    ctx.retries = 3;
    return ctx;
  endfunction

  // Intermediate with one child engine (rank 0) on port 0 and its second
  // port 1, parent port 3, second parent port 2
  function kay_model_links_context intermediate();
    kay_model_links_context ctx = new();
    ctx.role = `KAY_ROLE_INTER;
    place(ctx, 0, 0, 1);
    ctx.parent_port = 3;
    ctx.parent2_port = 2;
    ctx.parent2_en = 1;
    ctx.retries = 3;
    ctx.set_alt(0, 1, 1);
    return ctx;
  endfunction

  // Root with child engines 0 and 1 on ports 0 and 1, member 2 on port 2,
  // and port 3 the second port of port 0
  function kay_model_links_context root();
    kay_model_links_context ctx = new();
    ctx.role = `KAY_ROLE_ROOT;
    place(ctx, 0, 0, 1);
    place(ctx, 1, 1, 1);
    place(ctx, 2, 2, 0);
    ctx.retries = 3;
    ctx.set_alt(0, 3, 1);
    return ctx;
  endfunction

  function void place(kay_model_links_context ctx, int rank, int port, bit child);
    ctx.members[rank] = 1'b1;
    ctx.port_mask[port][rank] = 1'b1;
    ctx.children[rank] = child;
  endfunction

  function bit [31:0] cfg1(kay_model_links_context ctx, int gid);
    return {8'd1, 8'(gid - 100), 2'd0, 6'd5, ctx.parent2_en, 3'(ctx.parent2_port), 1'b0, 3'(ctx.parent_port)};
  endfunction

  // ALT_PORTS bits of the build's ports
  function bit [31:0] alt_mask();
    return env.ports >= 8 ? 32'hFFFF_FFFF : (32'd1 << (4 * env.ports)) - 1;
  endfunction

  // Every staging register, so that nothing of an earlier case is left
  task stage_links(kay_model_links_context ctx, int gid);
    env.host.write_ok(`KAY_REG_MEMBER_LO, ctx.members[31:0]);
    env.host.write_ok(`KAY_REG_MEMBER_HI, ctx.members[63:32]);
    env.host.write_ok(`KAY_REG_CHILD_LO, ctx.children[31:0]);
    env.host.write_ok(`KAY_REG_CHILD_HI, ctx.children[63:32]);
    env.host.write_ok(`KAY_REG_CFG0, {1'b0, 7'd2, 24'd0} | ctx.role);
    env.host.write_ok(`KAY_REG_CFG1, cfg1(ctx, gid));
    env.host.write_ok(`KAY_REG_TIMEOUT, 1000);
    env.host.write_ok(`KAY_REG_PTIMEOUT, {4'd0, 4'(ctx.retries), 24'd5000});
    env.host.write_ok(`KAY_REG_BASE_CHUNK, 0);
    env.host.write_ok(`KAY_REG_RETRY, 100);
    env.host.write_cfg2(0);
    env.host.write_ok(`KAY_REG_ALT_PORTS, ctx.alt_ports);
    for (int port = 0; port < env.ports; port++) begin
      env.host.write_ok(`KAY_REG_PORT_MASK + 8 * port, ctx.port_mask[port][31:0]);
      env.host.write_ok(`KAY_REG_PORT_MASK + 8 * port + 4, ctx.port_mask[port][63:32]);
    end
  endtask

  // The flat model sees the members that are not child engines, which are
  // the ones that receive status packets
  function kay_model_context flat_context(kay_model_links_context ctx);
    kay_model_context flat = new();
    flat.members = ctx.members & ~ctx.children;
    for (int port = 0; port < MAX_PORTS; port++) flat.port_mask[port] = ctx.port_mask[port] & ~ctx.children;
    flat.quota = 2;
    flat.timeout = 1000;
    flat.epoch = 1;
    flat.count = env.lanes;
    return flat;
  endfunction

  // LOAD of a staged context; the model learns of a LOAD that was taken
  task load_links(kay_model_links_context ctx, int gid, output bit [31:0] status);
    longint write_time;
    stage_links(ctx, gid);
    write_time = now;
    env.host.command(`KAY_CMD_LOAD, gid, status);
    if (!status[1]) begin
      env.model.load(gid, flat_context(ctx), write_time);
      env.model.uplinks[gid].load(ctx.parent_port, ctx.parent2_port, ctx.parent2_en && ctx.role != `KAY_ROLE_ROOT,
                                  5000);
    end
  endtask

  task link_command(int gid, bit value, output bit [31:0] status);
    int polls = 0;
    env.host.write_ok(`KAY_REG_CMD, {4'(`KAY_CMD_LINK), 19'd0, value, 8'(gid)});
    do begin
      env.host.read_ok(`KAY_REG_CMD_STATUS, status);
      if (++polls > 200) begin
        env.fail($sformatf("LINK of group %0d still busy after %0d polls", gid, polls));
        break;
      end
    end while (status[0]);
  endtask

  // GROUP_LINK and GROUP_TOGGLES against the model
  task expect_link_state(int gid, string what);
    kay_model_uplink uplink = env.model.uplinks[gid];
    env.host.write_ok(`KAY_REG_GROUP_SEL, gid);
    expect_register(`KAY_REG_GROUP_LINK, uplink.group_link(env.ports), 32'hFFFF_FFFF,
                    $sformatf("GROUP_LINK of group %0d %s", gid, what));
    expect_register(`KAY_REG_GROUP_TOGGLES, uplink.group_toggles(), 32'hFFFF_FFFF,
                    $sformatf("GROUP_TOGGLES of group %0d %s", gid, what));
  endtask

  // A refused command sets CMD_STATUS.refused and the cmd_refused cause,
  // which raises irq while enabled
  task expect_refusal(bit [31:0] status, string what);
    if (!status[1]) env.fail($sformatf("%s was not refused (CMD_STATUS %08h)", what, status));
    expect_register(`KAY_REG_INT_STATUS, 32'h2, 32'h2, {"cmd_refused after ", what});
    if (!env.axil.irq) env.fail({"irq low with cmd_refused enabled, after ", what});
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h2);
    cycles(4);
    if (env.axil.irq) env.fail({"irq still high after cmd_refused was cleared, after ", what});
  endtask

  task expect_taken(bit [31:0] status, string what);
    if (status[1] || !status[2]) env.fail($sformatf("%s ended with CMD_STATUS %08h", what, status));
    expect_register(`KAY_REG_INT_STATUS, 32'h0, 32'h2, {"cmd_refused clear after ", what});
  endtask

  task release_group(int gid);
    env.host.teardown(gid);
    env.host.wait_free(gid, 5000);
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h1);
  endtask

  // No staged second-tree field may reach the scenario's groups, whose
  // staging leaves ALT_PORTS alone
  task run_scenario();
    env.host.write_ok(`KAY_REG_ALT_PORTS, 0);
    env.load_all();
    env.plan_all(100);
    finish_traffic(100000);
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask

  function bit ports_fit();
    if (env.ports >= 4 && env.ports < 8) return 1;
    env.fail($sformatf("the second-tree register tests need 4 to 7 ports, not %0d", env.ports));
    return 0;
  endfunction
endclass

// ----------------------------------------------------------------------------
// LOAD rules of the second-tree fields, each beside a context that is taken
// ----------------------------------------------------------------------------

class kay_test_link_refusals extends kay_test_links;
  int cases;

  function new(kay_env env);
    super.new(env);
  endfunction

  // The model must name the rule the case was built for. A context that is
  // taken is read back over other staged values and torn down again.
  task attempt(kay_model_links_context ctx, kay_links_refusal_e designed, string what);
    kay_links_refusal_e rule;
    int gid;
    int state;
    int generation;
    bit [31:0] status;
    kay_model_links_context other;

    rule = ctx.refusal(env.ports);
    gid = next_group++;
    cases++;
    if (rule != designed)
      env.fail($sformatf("%s: the model gives rule %s, the case was built for %s", what, rule.name(), designed.name()));
    load_links(ctx, gid, status);
    if (rule != LINKS_TAKEN) begin
      expect_refusal(status, $sformatf("LOAD of %s", what));
      env.host.group_state(gid, state, generation);
      if (state != STATUS_FREE)
        env.fail($sformatf("group %0d in state %0d after a refused LOAD of %s", gid, state, what));
      return;
    end
    expect_taken(status, $sformatf("LOAD of %s", what));
    expect_link_state(gid, {"after the LOAD of ", what});

    // READ over a leaf's staged fields
    other = leaf();
    other.parent2_port = 1;
    env.host.write_ok(`KAY_REG_CFG1, cfg1(other, 0));
    env.host.write_ok(`KAY_REG_ALT_PORTS, ~ctx.alt_ports);
    env.host.command(`KAY_CMD_READ, gid, status);
    if (status[1]) env.fail($sformatf("READ of %s was refused", what));
    expect_register(`KAY_REG_CFG1, {24'd0, ctx.cfg1_parent2(), 4'd0}, 32'hF0,
                    $sformatf("CFG1 bits 7:4 read back from %s", what));
    expect_register(`KAY_REG_ALT_PORTS, ctx.alt_ports, alt_mask(), $sformatf("ALT_PORTS read back from %s", what));
    release_group(gid);
  endtask

  virtual task body();
    kay_model_links_context ctx;
    if (!ports_fit()) return;
    env.host.write_ok(`KAY_REG_INT_ENABLE, 32'h2);

    // Contexts that are taken
    attempt(leaf(), LINKS_TAKEN, "a leaf with a second parent port");
    attempt(intermediate(), LINKS_TAKEN, "an intermediate with both second ports");
    attempt(root(), LINKS_TAKEN, "a root with a second port");
    ctx = leaf();
    ctx.parent2_en = 0;
    ctx.parent2_port = ctx.parent_port;
    attempt(ctx, LINKS_TAKEN, "a leaf whose disabled second parent port is its parent port");
    ctx = leaf();
    ctx.parent2_en = 0;
    ctx.parent2_port = 0;
    attempt(ctx, LINKS_TAKEN, "a leaf whose disabled second parent port carries members");

    // Second parent port in a root
    ctx = root();
    ctx.parent2_port = 3;
    ctx.set_alt(0, 3, 0);
    ctx.parent2_en = 1;
    attempt(ctx, LINKS_ROOT_PARENT2, "a root with an enabled second parent port");
    ctx.parent2_en = 0;
    attempt(ctx, LINKS_TAKEN, "a root with CFG1 bits 6:4 set and the enable clear");

    // Second parent port out of range
    ctx = leaf();
    ctx.parent2_port = env.ports;
    attempt(ctx, LINKS_PARENT2_RANGE, "a second parent port at PORTS");
    ctx.parent2_port = 7;
    attempt(ctx, LINKS_PARENT2_RANGE, "a second parent port of 7");
    ctx.parent2_en = 0;
    attempt(ctx, LINKS_TAKEN, "a disabled second parent port of 7");

    // Second parent port equal to the parent port
    ctx = leaf();
    ctx.parent2_port = ctx.parent_port;
    attempt(ctx, LINKS_PARENT2_IS_PARENT, "a second parent port equal to the parent port");

    // Second parent port carrying members
    ctx = leaf();
    ctx.parent2_port = 0;
    attempt(ctx, LINKS_PARENT2_MEMBERS, "a second parent port carrying two members");
    ctx = leaf();
    ctx.port_mask[0][1] = 1'b0;
    ctx.port_mask[1][1] = 1'b1;
    ctx.parent2_port = 1;
    attempt(ctx, LINKS_PARENT2_MEMBERS, "a second parent port carrying one member");

    // Retry limit below 2
    ctx = leaf();
    ctx.retries = 1;
    attempt(ctx, LINKS_PARENT2_RETRIES, "a second parent port with one retry");
    ctx.parent2_en = 0;
    attempt(ctx, LINKS_TAKEN, "a leaf with one retry and no second parent port");
    ctx = leaf();
    ctx.retries = 2;
    attempt(ctx, LINKS_TAKEN, "a second parent port with two retries");
    ctx = intermediate();
    ctx.retries = 1;
    attempt(ctx, LINKS_PARENT2_RETRIES, "an intermediate with a second parent port and one retry");

    // Second port of a port that does not carry exactly one child engine
    ctx = root();
    ctx.set_alt(2, 3, 1);
    ctx.set_alt(0, 3, 0);
    attempt(ctx, LINKS_ALT_NOT_ONE_CHILD, "a second port of a member's port");
    ctx = root();
    place(ctx, 3, 0, 1);
    attempt(ctx, LINKS_ALT_NOT_ONE_CHILD, "a second port of a port with two child engines");
    ctx = root();
    place(ctx, 3, 0, 0);
    attempt(ctx, LINKS_ALT_NOT_ONE_CHILD, "a second port of a port with a child engine and a member");
    ctx = root();
    ctx.port_mask[2] = 0;
    ctx.members[2] = 1'b0;
    ctx.set_alt(0, 3, 0);
    ctx.set_alt(2, 3, 1);
    attempt(ctx, LINKS_ALT_NOT_ONE_CHILD, "a second port of an empty port");
    ctx = leaf();
    ctx.parent2_en = 0;
    ctx.set_alt(1, 2, 1);
    attempt(ctx, LINKS_ALT_NOT_ONE_CHILD, "a second port in a leaf");
    ctx = root();
    ctx.set_alt(0, 3, 0);
    ctx.set_alt(7, 3, 1);
    attempt(ctx, env.ports > 7 ? LINKS_ALT_NOT_ONE_CHILD : LINKS_TAKEN,
            "a second port of port 7, whose field ALT_PORTS keeps only at PORTS 8");

    // Second port equal to its port, or out of range
    ctx = root();
    ctx.set_alt(0, 0, 1);
    attempt(ctx, LINKS_ALT_SELF, "a port that is its own second port");
    ctx = root();
    ctx.set_alt(0, env.ports, 1);
    attempt(ctx, LINKS_ALT_RANGE, "a second port at PORTS");
    ctx.set_alt(0, 7, 1);
    attempt(ctx, LINKS_ALT_RANGE, "a second port of 7");
    ctx.set_alt(0, 7, 0);
    attempt(ctx, LINKS_TAKEN, "a disabled second port of 7");

    // Second port carrying members
    ctx = root();
    ctx.set_alt(0, 2, 1);
    attempt(ctx, LINKS_ALT_MEMBERS, "a second port carrying a member");
    ctx = root();
    ctx.set_alt(0, 1, 1);
    attempt(ctx, LINKS_ALT_MEMBERS, "a second port carrying another child engine");

    // Second port equal to a parent port
    ctx = intermediate();
    ctx.set_alt(0, 3, 1);
    attempt(ctx, LINKS_ALT_PARENT, "a second port equal to the parent port");
    ctx = intermediate();
    ctx.set_alt(0, 2, 1);
    attempt(ctx, LINKS_ALT_PARENT, "a second port equal to the second parent port");
    ctx.parent2_en = 0;
    attempt(ctx, LINKS_TAKEN, "a second port equal to a disabled second parent port");
    ctx = root();
    ctx.parent_port = 3;
    attempt(ctx, LINKS_TAKEN, "a root's second port equal to its ignored parent port");

    // Two ports with one second port
    ctx = root();
    ctx.set_alt(1, 3, 1);
    attempt(ctx, LINKS_ALT_SHARED, "two ports with the same second port");
    ctx.set_alt(1, 3, 0);
    attempt(ctx, LINKS_TAKEN, "a second port equal to another port's disabled one");
    $display("link refusals: %0d cases", cases);

    run_scenario();
  endtask
endclass

// ----------------------------------------------------------------------------
// GROUP_LINK, GROUP_TOGGLES, uplink_left, the LINK command and VERSION
// ----------------------------------------------------------------------------

class kay_test_link_registers extends kay_test_links;
  function new(kay_env env);
    super.new(env);
  endfunction

  task link_step(int gid, bit value, string what);
    bit [31:0] status;
    link_command(gid, value, status);
    expect_taken(status, what);
    if (env.model.uplinks[gid].link(value, now)) env.fail($sformatf("the model refuses %s", what));
    expect_link_state(gid, {"after ", what});
  endtask

  task expect_no_toggle_counts(string what);
    bit [31:0] value;
    for (int port = 0; port < env.ports; port++)
      for (int index = `KAY_CNT2_UPLINK_LEFT; index < COUNTERS; index++) begin
        env.host.read_ok(`KAY_REG_PORT_CNT2 + 16'h40 * port + 4 * index, value);
        if (value != 0)
          env.fail($sformatf("%s: port %0d counter %s reads %0d, expected 0", what, port, port_counter2_name(index),
                             value));
      end
    expect_register(`KAY_REG_INT_STATUS, 0, 32'd1 << `KAY_INT_LINK_TOGGLE, {"link_toggle clear ", what});
  endtask

  virtual task body();
    bit [31:0] status;
    kay_model_links_context ctx;
    kay_model_links_context plain;
    kay_model_links_context top;
    int switching;
    int fixed;
    int parent;
    if (!ports_fit()) return;
    ctx = leaf();
    plain = leaf();
    top = root();
    switching = next_group++;
    fixed = next_group++;
    parent = next_group++;

    // VERSION stays at 1.4 until the release raises it
    expect_register(`KAY_REG_VERSION, 32'h0000_0104, 32'hFFFF_FFFF, "VERSION");

    // Staged ALT_PORTS holds the build's ports
    env.host.write_ok(`KAY_REG_ALT_PORTS, 32'hFFFF_FFFF);
    expect_register(`KAY_REG_ALT_PORTS, 32'hFFFF_FFFF, alt_mask(), "staged ALT_PORTS");
    env.host.write_ok(`KAY_REG_ALT_PORTS, 32'h5A5A_5A5A);
    expect_register(`KAY_REG_ALT_PORTS, 32'h5A5A_5A5A, alt_mask(), "staged ALT_PORTS");
    env.host.write_ok(`KAY_REG_INT_ENABLE, 32'h2 | 32'd1 << `KAY_INT_LINK_TOGGLE);

    // LINK of a free group
    link_command(switching, 1, status);
    expect_refusal(status, "LINK of a free group");

    // A leaf with a second parent port, a leaf without, and a root
    plain.parent2_en = 0;
    load_links(ctx, switching, status);
    expect_taken(status, "LOAD of the switching leaf");
    load_links(plain, fixed, status);
    expect_taken(status, "LOAD of the leaf without a second parent port");
    load_links(top, parent, status);
    expect_taken(status, "LOAD of the root");
    expect_link_state(switching, "after its LOAD");
    expect_link_state(fixed, "after its LOAD");
    expect_link_state(parent, "after its LOAD");

    // Refused for a group without a second parent port
    link_command(fixed, 1, status);
    expect_refusal(status, "LINK of a leaf without a second parent port");
    link_command(parent, 1, status);
    expect_refusal(status, "LINK of a root");
    expect_link_state(fixed, "after a refused LINK");

    // Each change moves the generation on, which wraps after four; naming
    // the current uplink changes nothing
    link_step(switching, 0, "LINK to the current first uplink");
    link_step(switching, 1, "LINK to the second uplink");
    link_step(switching, 1, "LINK to the current second uplink");
    link_step(switching, 0, "LINK back to the first uplink");
    link_step(switching, 1, "the third change of uplink");
    link_step(switching, 0, "the fourth change of uplink");
    link_step(switching, 1, "the fifth change of uplink");
    expect_link_state(fixed, "after LINK commands of another group");
    expect_link_state(parent, "after LINK commands of another group");

    // A LINK is not a toggle: no count, no uplink_left, no interrupt
    expect_no_toggle_counts("after LINK commands");
    cycles(4);
    if (env.axil.irq) env.fail("irq high after LINK commands");

    // LOAD starts the group again on its first uplink at generation 0
    release_group(switching);
    load_links(ctx, switching, status);
    expect_taken(status, "LOAD of the switching leaf after its teardown");
    expect_link_state(switching, "after its second LOAD");
    link_step(switching, 1, "LINK after the second LOAD");
    release_group(switching);
    release_group(fixed);
    release_group(parent);
    expect_no_toggle_counts("after the teardowns");

    run_scenario();
    expect_no_toggle_counts("after traffic");
  endtask
endclass

// ----------------------------------------------------------------------------
// Test by name
// ----------------------------------------------------------------------------

function automatic kay_test kay_test_create_links(string name, kay_env env);
  kay_test_link_refusals link_refusals;
  kay_test_link_registers link_registers;
  case (name)
    "link_refusals": begin
      link_refusals = new(env);
      return link_refusals;
    end
    "link_registers": begin
      link_registers = new(env);
      return link_registers;
    end
    default: return kay_test_create_opcodes(name, env);
  endcase
endfunction
