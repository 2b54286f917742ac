// ============================================================================
// kay_tb_tests_exact.svh
// Top-level tests of exact groups and slot pairs
// ============================================================================

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------

class kay_test_exact extends kay_test_stats;
  // Cycles from a copy's last beat to its decision and NACK, and from a
  // chunk's last result to the free of its slots
  localparam int DECIDE_CYCLES = 100;
  localparam int FREE_CYCLES = 100;

  kay_group_cfg exact_groups[$];
  kay_group_cfg plain_groups[$];
  int           steps;
  int           refusals;

  function new(kay_env env);
    super.new(env);
    foreach (env.scenario.groups[index])
      if (env.scenario.groups[index].exact()) exact_groups.push_back(env.scenario.groups[index]);
      else plain_groups.push_back(env.scenario.groups[index]);
  endfunction

  function bit enough_groups(int exact_wanted, int plain_wanted);
    if (exact_groups.size() >= exact_wanted && plain_groups.size() >= plain_wanted) return 1;
    env.fail($sformatf("scenario has %0d exact and %0d other groups, the test needs %0d and %0d",
                       exact_groups.size(), plain_groups.size(), exact_wanted, plain_wanted));
    return 0;
  endfunction

  function kay_member lead_of(kay_group_cfg cfg);
    return env.member(cfg.gid, cfg.ranks[0]);
  endfunction

  // Retries after busy NACKs wait for the test to release them
  function void hold_retries(kay_group_cfg cfg, bit hold);
    foreach (cfg.ranks[slot]) begin
      kay_member member = env.member(cfg.gid, cfg.ranks[slot]);
      member.busy_delay_min = hold ? 1000000 : 40;
      member.busy_delay_max = hold ? 1000000 : 300;
    end
  endfunction

  task wait_copy(kay_member member, int chunk);
    longint start = now;
    while (member.has_queued(chunk) || member.driver.sending) begin
      cycles(1);
      if (now - start > 4000) begin
        env.fail($sformatf("group %0d rank %0d chunk %0d not sent", member.cfg.gid, member.rank, chunk));
        return;
      end
    end
    cycles(DECIDE_CYCLES);
  endtask

  // A member's copy of a chunk, its first send or a held retry, settled
  // before the next step; its port's busy counter must move as the pair
  // ledger of the model decides
  task send_step(string step, kay_member member, int chunk);
    kay_group_cfg cfg = member.cfg;
    int key = cfg.gid * 65536 + chunk;
    bit refused = env.model.pairs.decide(key, cfg.exact(), cfg.quota);
    int busy_before;
    int busy_after;
    read_counter(member.port, `KAY_RSN_BUSY, busy_before);
    if (member.state.exists(cfg.index_of(chunk))) delay_send(member, chunk, now);
    else member.plan(chunk, now);
    wait_copy(member, chunk);
    steps++;
    refusals += refused;
    read_counter(member.port, `KAY_RSN_BUSY, busy_after);
    if (busy_after != busy_before + refused)
      env.fail($sformatf("%s: group %0d chunk %0d %s, port %0d busy counter went from %0d to %0d, pairs%s", step,
                         cfg.gid, chunk, refused ? "must be refused" : "must be taken", member.port, busy_before,
                         busy_after, env.model.pairs.describe()));
  endtask

  // Every member sends the chunk, and its slots are free once the results
  // have left
  task complete(kay_group_cfg cfg, int chunk);
    foreach (cfg.ranks[slot]) env.member(cfg.gid, cfg.ranks[slot]).plan(chunk, now);
    wait_group_chunk(cfg, chunk, 5000);
    cycles(FREE_CYCLES);
    env.model.pairs.release_chunk(cfg.gid * 65536 + chunk);
  endtask

  // The rest of every group's chunks, with the usual retries
  task run_rest(int skew);
    if (steps > 0) $display("exact steps: %0d copies decided one at a time, %0d refused by the ledger", steps, refusals);
    foreach (env.scenario.groups[index]) hold_retries(env.scenario.groups[index], 0);
    env.plan_all(skew);
    finish_traffic(200000);
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask
endclass

// ----------------------------------------------------------------------------
// Exact misses refused for want of a pair or of quota
// ----------------------------------------------------------------------------

class kay_test_exact_busy extends kay_test_exact;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    kay_group_cfg plain;
    kay_group_cfg wide;
    kay_group_cfg pair_quota;
    kay_group_cfg odd_quota;
    kay_member filler;
    kay_member asker;
    int half = env.slots / 2;

    if (!enough_groups(3, 1)) return;
    plain = plain_groups[0];
    wide = exact_groups[0];
    pair_quota = exact_groups[1];
    odd_quota = exact_groups[2];
    if (env.slots != 8 || plain.ranks.size() < 2 || plain.chunks < env.slots + half + 3 || wide.chunks < 5 ||
        pair_quota.chunks < 3 || odd_quota.chunks < 3) begin
      env.fail("the test needs SLOTS 8, an ordinary group of two members and 15 chunks, and exact groups of 5, 3, 3");
      return;
    end
    plain.quota = env.slots;
    wide.quota = 4;
    pair_quota.quota = 2;
    odd_quota.quota = 3;
    foreach (env.scenario.groups[index]) hold_retries(env.scenario.groups[index], 1);
    env.load_all();
    filler = lead_of(plain);
    asker = lead_of(wide);

    // Ordinary chunks fill every slot in pairs, and the first chunk of each
    // pair completes, leaving one free slot in every pair
    for (int index = 0; index < env.slots; index++) send_step("fill", filler, plain.chunk_at(index));
    for (int index = 0; index < env.slots; index += 2) complete(plain, plain.chunk_at(index));
    if (env.model.pairs.free_pairs() != 0 || env.model.pairs.free_slots() != half)
      env.fail($sformatf("ledger after the fill:%s", env.model.pairs.describe()));
    send_step("exact miss with single slots free", asker, wide.chunk_at(0));

    // The single slots are taken by ordinary chunks, and the older chunks
    // complete, so that every pair again holds one chunk
    for (int index = env.slots; index < env.slots + half; index++)
      send_step("single slots", filler, plain.chunk_at(index));
    for (int index = 1; index < env.slots; index += 2) complete(plain, plain.chunk_at(index));
    send_step("exact retry with single slots free", asker, wide.chunk_at(0));

    // Two pairs free: the retry is taken, a second exact chunk too, and a
    // third is over the quota of 4
    complete(plain, plain.chunk_at(env.slots));
    complete(plain, plain.chunk_at(env.slots + 1));
    send_step("exact retry with a pair free", asker, wide.chunk_at(0));
    send_step("second exact chunk", asker, wide.chunk_at(1));
    send_step("third exact chunk over quota 4", asker, wide.chunk_at(2));
    complete(wide, wide.chunk_at(0));
    complete(wide, wide.chunk_at(1));
    send_step("third exact chunk after two completions", asker, wide.chunk_at(2));
    complete(wide, wide.chunk_at(2));
    for (int index = env.slots + 2; index < env.slots + half; index++) complete(plain, plain.chunk_at(index));

    // Quota 2 holds one exact chunk, and quota 3 no more
    for (int index = 0; index < 2; index++) begin
      kay_group_cfg cfg = index == 0 ? pair_quota : odd_quota;
      kay_member member = lead_of(cfg);
      string what = $sformatf("quota %0d", cfg.quota);
      send_step({what, ", first exact chunk"}, member, cfg.chunk_at(0));
      send_step({what, ", ordinary chunk beside it"}, filler, plain.chunk_at(env.slots + half + index));
      send_step({what, ", second exact chunk"}, member, cfg.chunk_at(1));
      complete(cfg, cfg.chunk_at(0));
      send_step({what, ", second exact chunk after the first"}, member, cfg.chunk_at(1));
      complete(cfg, cfg.chunk_at(1));
      complete(plain, plain.chunk_at(env.slots + half + index));
    end

    // SLOTS/2 exact chunks hold every slot, so neither kind of miss is taken
    send_step("capacity", asker, wide.chunk_at(3));
    send_step("capacity", asker, wide.chunk_at(4));
    send_step("capacity", lead_of(pair_quota), pair_quota.chunk_at(2));
    send_step("capacity", lead_of(odd_quota), odd_quota.chunk_at(2));
    send_step("ordinary miss at capacity", filler, plain.chunk_at(env.slots + half + 2));
    complete(wide, wide.chunk_at(3));
    complete(wide, wide.chunk_at(4));
    complete(pair_quota, pair_quota.chunk_at(2));
    complete(odd_quota, odd_quota.chunk_at(2));
    send_step("ordinary retry after capacity", filler, plain.chunk_at(env.slots + half + 2));
    complete(plain, plain.chunk_at(env.slots + half + 2));
    if (env.model.pairs.ambiguous) $display("exact busy: the ledger met a free choice of half-used pair");

    run_rest(100);
  endtask
endclass

// ----------------------------------------------------------------------------
// Pairs and halves of pairs taken again by the other kind of chunk
// ----------------------------------------------------------------------------

class kay_test_exact_reuse extends kay_test_exact;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    kay_group_cfg plain;
    kay_group_cfg exact_group;
    kay_member filler;
    kay_member asker;
    int half = env.slots / 2;
    int next_plain = 0;
    int next_exact = 0;

    if (!enough_groups(1, 1)) return;
    plain = plain_groups[0];
    exact_group = exact_groups[0];
    if (plain.chunks < 3 * env.slots || exact_group.chunks < half + 3) begin
      env.fail("the groups need 3 x SLOTS and SLOTS/2 + 3 chunks");
      return;
    end
    plain.quota = env.slots;
    exact_group.quota = env.slots;
    foreach (env.scenario.groups[index]) hold_retries(env.scenario.groups[index], 1);
    env.load_all();
    filler = lead_of(plain);
    asker = lead_of(exact_group);

    // Every pair is last held by two ordinary chunks, then by one exact chunk
    for (int index = 0; index < env.slots; index++)
      send_step("ordinary fill", filler, plain.chunk_at(next_plain + index));
    for (int index = 0; index < env.slots; index++) complete(plain, plain.chunk_at(next_plain + index));
    next_plain += env.slots;
    for (int index = 0; index < half; index++) send_step("exact fill", asker, exact_group.chunk_at(index));
    send_step("ordinary miss with every pair exact", filler, plain.chunk_at(next_plain));
    for (int index = 0; index < half; index++) complete(exact_group, exact_group.chunk_at(index));
    next_exact = half;

    // Both halves of every freed exact pair go to ordinary chunks
    send_step("ordinary retry", filler, plain.chunk_at(next_plain));
    for (int index = 1; index < env.slots; index++)
      send_step("ordinary refill", filler, plain.chunk_at(next_plain + index));
    for (int index = 0; index < env.slots; index++) complete(plain, plain.chunk_at(next_plain + index));
    next_plain += env.slots;

    // Mixed: an exact chunk, a pair of ordinary chunks, another exact chunk
    // and a lone ordinary chunk leave one single slot and no free pair
    send_step("mixed", asker, exact_group.chunk_at(next_exact));
    send_step("mixed", filler, plain.chunk_at(next_plain));
    send_step("mixed", filler, plain.chunk_at(next_plain + 1));
    send_step("mixed", asker, exact_group.chunk_at(next_exact + 1));
    send_step("mixed", filler, plain.chunk_at(next_plain + 2));
    send_step("exact miss beside a half-used pair", asker, exact_group.chunk_at(next_exact + 2));

    // The first exact chunk completes, and its pair goes to the lone chunk's
    // partner and another ordinary chunk before the exact retry finds none
    complete(exact_group, exact_group.chunk_at(next_exact));
    send_step("ordinary beside the lone chunk", filler, plain.chunk_at(next_plain + 3));
    send_step("ordinary in the freed exact pair", filler, plain.chunk_at(next_plain + 4));
    send_step("exact retry with one single slot", asker, exact_group.chunk_at(next_exact + 2));

    // The two ordinary chunks of one pair complete, and the retry takes it
    complete(plain, plain.chunk_at(next_plain));
    complete(plain, plain.chunk_at(next_plain + 1));
    send_step("exact retry in a pair of two ordinary chunks", asker, exact_group.chunk_at(next_exact + 2));
    complete(exact_group, exact_group.chunk_at(next_exact + 1));
    complete(exact_group, exact_group.chunk_at(next_exact + 2));
    for (int index = 2; index < 5; index++) complete(plain, plain.chunk_at(next_plain + index));
    if (env.model.pairs.free_pairs() != half)
      env.fail($sformatf("ledger at the end of the steps:%s", env.model.pairs.describe()));
    if (env.model.pairs.ambiguous) $display("exact reuse: the ledger met a free choice of half-used pair");

    run_rest(100);
  endtask
endclass

// ----------------------------------------------------------------------------
// Memory errors in either half of an exact word
// ----------------------------------------------------------------------------

class kay_test_exact_ecc extends kay_test_exact;
  function new(kay_env env);
    super.new(env);
  endfunction

  task read_ecc(output int corrected, output int uncorrected);
    bit [31:0] word;
    env.host.read_ok(`KAY_REG_ECC_CORR, word);
    corrected = word;
    env.host.read_ok(`KAY_REG_ECC_UNCORR, word);
    uncorrected = word;
  endtask

  virtual task body();
    kay_group_cfg cfg;
    int bank = plusarg("BANK", 1) % env.ports;

    if (!enough_groups(1, 0)) return;
    cfg = exact_groups[0];
    if (cfg.chunks < 4 || cfg.count < ROWS_MAX * env.lanes || cfg.ranks.size() < 2) begin
      env.fail("the exact group needs four full chunks and two members");
      return;
    end
    env.model.early_aborts = 1;
    env.calm = 0;
    env.ecc_expected = 1;
    env.capture_touched = 1;
    env.load_all();
    env.host.write_ok(`KAY_REG_INT_ENABLE, 32'h1C);

    // Single-bit then double-bit errors, in the even and then the odd half
    for (int bits = 1; bits <= 2; bits++)
      for (int half = 0; half < 2; half++) begin
        int chunk = cfg.chunk_at(2 * (bits - 1) + half);
        string what = $sformatf("%s error in the %s half", bits == 1 ? "single-bit" : "double-bit",
                                half == 0 ? "even" : "odd");
        int corrected[2];
        int uncorrected[2];
        int aborts;
        int flips;
        bit [31:0] causes;
        bit [31:0] info;
        bit [31:0] chunk_word;

        aborts = env.sb.nacks[`KAY_OP_NACK_ABORT];
        flips = flips_done;
        read_ecc(corrected[0], uncorrected[0]);
        clear_capture();
        env.host.write_ok(`KAY_REG_INT_STATUS, 32'h1C);

        // The lead's rows are written with the fault, and the others read them
        flip_acc_bits = bits;
        flip_acc_half = half;
        flip_acc_bank = bank;
        lead_of(cfg).plan(chunk, now);
        cycles(300);
        foreach (cfg.ranks[slot]) if (slot > 0) env.member(cfg.gid, cfg.ranks[slot]).plan(chunk, now);
        wait_group_chunk(cfg, chunk, 20000);
        cycles(200);

        read_ecc(corrected[1], uncorrected[1]);
        env.host.read_ok(`KAY_REG_INT_STATUS, causes);
        read_capture(info, chunk_word);
        aborts = env.sb.nacks[`KAY_OP_NACK_ABORT] - aborts;
        $display("exact ecc, %s of bank %0d: ECC_CORR +%0d ECC_UNCORR +%0d INT_STATUS %0h ERR_INFO %08h, %0d abort NACKs",
                 what, bank, corrected[1] - corrected[0], uncorrected[1] - uncorrected[0], causes, info, aborts);
        if (flips_done != flips + 1)
          env.fail($sformatf("%s: %0d faults placed, expected one", what, flips_done - flips));
        if (bits == 1) begin
          if (corrected[1] - corrected[0] != 1 || uncorrected[1] != uncorrected[0])
            env.fail($sformatf("%s: ECC_CORR +%0d ECC_UNCORR +%0d, expected +1 and +0", what,
                               corrected[1] - corrected[0], uncorrected[1] - uncorrected[0]));
          if (!causes[`KAY_INT_ECC_CORR] || causes[`KAY_INT_ECC_UNCORR])
            env.fail($sformatf("%s: INT_STATUS %08h", what, causes));
          if (aborts != 0) env.fail($sformatf("%s aborted the chunk", what));
          if (info[7]) env.fail($sformatf("%s captured as an error: ERR_INFO %08h", what, info));
        end else begin
          if (uncorrected[1] - uncorrected[0] < 1) env.fail($sformatf("%s not counted in ECC_UNCORR", what));
          if (!causes[`KAY_INT_ECC_UNCORR] || !causes[`KAY_INT_FIRST_ERROR])
            env.fail($sformatf("%s: INT_STATUS %08h", what, causes));
          if (aborts != cfg.ranks.size())
            env.fail($sformatf("%s: %0d abort NACKs for %0d members", what, aborts, cfg.ranks.size()));
          if ((info & 32'h0000_07B0) != {21'd0, 3'(bank), 1'b1, 1'b0, 2'd1, 4'd0})
            env.fail($sformatf("%s: ERR_INFO %08h, expected kind 1 and bank %0d", what, info, bank));
          env.model.ecc_found(cfg.gid);
        end
      end

    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h1C);
    run_rest(50);
  endtask
endclass

// ----------------------------------------------------------------------------
// Teardown with pairs in flight, a new load, and reset in mid-traffic
// ----------------------------------------------------------------------------

class kay_test_exact_teardown extends kay_test_exact;
  function new(kay_env env);
    super.new(env);
  endfunction

  // Chunks of the group from the given index on with a copy that was not
  // refused in time for its NACK, and no result yet
  function int waiting_chunks(kay_group_cfg cfg, int first_index);
    int total = 0;
    foreach (env.model.chunks[key]) begin
      kay_model_chunk record = env.model.chunks[key];
      bit decided = 0;
      if (record.group != cfg.gid || cfg.index_of(record.chunk) < first_index || record.results_total > 0) continue;
      foreach (record.copies[index])
        decided |= !record.copies[index].refused && record.copies[index].last_time + DECIDE_CYCLES < now;
      total += decided;
    end
    return total;
  endfunction

  // One member holds back its copies of every chunk after the first two, so
  // that the others' copies leave the group's quota of pairs waiting
  task hold_pairs(kay_group_cfg cfg, kay_member lagging);
    longint start = now;
    int wanted = cfg.quota / 2;
    for (int index = 2; index < cfg.chunks; index++) delay_send(lagging, cfg.chunk_at(index), now + 1000000);
    while (waiting_chunks(cfg, 2) < wanted && now - start < 20000) cycles(10);
    if (waiting_chunks(cfg, 2) < wanted)
      env.fail($sformatf("group %0d held %0d waiting chunks, expected %0d", cfg.gid, waiting_chunks(cfg, 2), wanted));
  endtask

  function void restart(kay_group_cfg cfg);
    foreach (cfg.ranks[slot]) begin
      kay_member member = env.member(cfg.gid, cfg.ranks[slot]);
      member.reset();
      for (int index = 0; index < cfg.chunks; index++) member.plan(cfg.chunk_at(index), now + 20 * slot);
    end
  endfunction

  virtual task body();
    kay_group_cfg torn[$];
    kay_group_cfg exact_group;
    kay_member lagging;
    kay_member lead;
    int state;
    int generation[2];
    int half = env.slots / 2;

    if (!enough_groups(1, 1)) return;
    exact_group = exact_groups[0];
    if (exact_group.ranks.size() < 2 || exact_group.chunks < half + 1) begin
      env.fail("the exact group needs two members and SLOTS/2 + 1 chunks");
      return;
    end
    torn.push_back(exact_group);
    torn.push_back(plain_groups[0]);
    env.calm = 0;
    env.model.decision_slack = 4000;
    env.host.write_ok(`KAY_REG_INT_ENABLE, 32'h1);
    env.load_all();
    env.plan_all(200);

    // Torn down with the exact group's pairs waiting
    lagging = env.member(exact_group.gid, exact_group.ranks[exact_group.ranks.size()-1]);
    hold_pairs(exact_group, lagging);
    env.host.group_state(exact_group.gid, state, generation[0]);
    foreach (torn[index]) env.host.teardown(torn[index].gid);
    foreach (torn[index]) begin
      env.host.wait_free(torn[index].gid, torn[index].timeout * 4 + 20000);
      foreach (env.members[slot]) if (env.members[slot].cfg == torn[index]) env.members[slot].abandon_all();
    end
    expect_register(`KAY_REG_INT_STATUS, 32'h1, 32'h1, "group_freed after teardown");
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h1);
    env.wait_members(200000);

    // Both groups loaded again at new bases and run to the end
    foreach (torn[index]) begin
      torn[index].base = (torn[index].base + 4000) & 16'hFFFF;
      env.host.load(torn[index]);
      restart(torn[index]);
    end
    env.host.group_state(exact_group.gid, state, generation[1]);
    if (state != STATUS_ACTIVE || generation[1] != ((generation[0] + 1) & 8'hFF))
      env.fail($sformatf("group %0d after its second load: status %0d generation %0d, first generation %0d",
                         exact_group.gid, state, generation[1], generation[0]));
    env.wait_members(200000);
    env.drain();
    env.check_end();

    // Reset while the exact group holds waiting pairs
    env.reset(reset_cycles);
    cycles(2);
    env.load_all();
    env.plan_all(100);
    hold_pairs(exact_group, lagging);
    $display("exact teardown: reset at cycle %0d with %0d exact chunks waiting", now, waiting_chunks(exact_group, 2));
    env.reset(reset_cycles);
    cycles(2);

    // After the reset the exact group can hold every pair, and no more
    exact_group.quota = env.slots;
    hold_retries(exact_group, 1);
    env.load_all();
    lead = lead_of(exact_group);
    for (int index = 0; index <= half; index++) send_step("pairs after reset", lead, exact_group.chunk_at(index));
    for (int index = 0; index < half; index++) complete(exact_group, exact_group.chunk_at(index));
    send_step("retry after reset", lead, exact_group.chunk_at(half));
    complete(exact_group, exact_group.chunk_at(half));
    run_rest(100);
  endtask
endclass

// ----------------------------------------------------------------------------
// LOAD rules of the exact flag, CFG2 bit 6 and the release number
// ----------------------------------------------------------------------------

class kay_test_exact_registers extends kay_test_exact;
  localparam bit [31:0] VERSION_1_4 = 32'h0000_0104;
  localparam bit [31:0] CFG2_FIELDS = 32'h373;
  localparam int E5M2 = 1;

  kay_group_cfg spare;

  function new(kay_env env);
    super.new(env);
  endfunction

  function bit [31:0] context_cfg0(int in_fmt, int out_fmt, int quota);
    bit [31:0] value = spare.cfg0();
    value[3:2]   = 2'(in_fmt);
    value[5:4]   = 2'(out_fmt);
    value[30:24] = 7'(quota);
    return value;
  endfunction

  function bit [31:0] context_cfg2(int in_fmt, int out_fmt, int reduce, bit exact);
    return {25'd0, exact, 1'(out_fmt >> 2), 1'(in_fmt >> 2), 2'd0, 2'(reduce)};
  endfunction

  // A taken LOAD is read back over another staged context and torn down; a
  // refused one raises cmd_refused and leaves the group free
  task try_load(int in_fmt, int out_fmt, int reduce, int quota, bit exact, bit taken);
    string what = $sformatf("LOAD with in_fmt %0d, out_fmt %0d, operator %0d, quota %0d and exact %0d", in_fmt,
                            out_fmt, reduce, quota, exact);
    kay_model_context ctx;
    bit [31:0] status;
    int state;
    int generation;

    env.host.stage(spare);
    env.host.write_ok(`KAY_REG_CFG0, context_cfg0(in_fmt, out_fmt, quota));
    env.host.write_cfg2(context_cfg2(in_fmt, out_fmt, reduce, exact));
    env.host.command(`KAY_CMD_LOAD, spare.gid, status);
    if (status[1] == taken || status[2] != taken)
      env.fail($sformatf("%s %s (CMD_STATUS %08h)", what, taken ? "was refused" : "was taken", status));
    if (status[1]) begin
      expect_register(`KAY_REG_INT_STATUS, 1 << `KAY_INT_CMD_REFUSED, 1 << `KAY_INT_CMD_REFUSED,
                      {"cmd_refused after ", what});
      if (!env.axil.irq) env.fail({"irq low with cmd_refused enabled, after ", what});
      env.host.write_ok(`KAY_REG_INT_STATUS, 1 << `KAY_INT_CMD_REFUSED);
      cycles(4);
      if (env.axil.irq) env.fail({"irq still high after cmd_refused was cleared, after ", what});
      env.host.group_state(spare.gid, state, generation);
      if (state != STATUS_FREE)
        env.fail($sformatf("group %0d in state %0d after a refused %s", spare.gid, state, what));
      return;
    end

    ctx = spare.model_context();
    ctx.in_fmt = in_fmt;
    ctx.out_fmt = out_fmt;
    ctx.reduce = {exact, 2'(reduce)};
    ctx.quota = quota;
    env.model.load(spare.gid, ctx, now);
    env.host.write_ok(`KAY_REG_CFG0, context_cfg0(in_fmt ^ 1, out_fmt ^ 1, quota ^ 1));
    env.host.write_cfg2(context_cfg2(in_fmt ^ 4, out_fmt ^ 4, reduce ^ 1, !exact));
    env.host.command(`KAY_CMD_READ, spare.gid, status);
    if (status[1]) env.fail({"READ refused after ", what});
    expect_register(`KAY_REG_CFG0, context_cfg0(in_fmt, out_fmt, quota), 32'h7F00_003C,
                    {"read-back CFG0 after ", what});
    expect_register(`KAY_REG_CFG2, context_cfg2(in_fmt, out_fmt, reduce, exact), CFG2_FIELDS,
                    {"read-back CFG2 after ", what});
    env.host.teardown(spare.gid);
    env.host.wait_free(spare.gid, 5000);
  endtask

  virtual task body();
    int others[] = '{0, 3, 4, 5, 6};
    bit [31:0] value;
    spare = new();
    spare.copy_from(env.scenario.groups[0]);
    spare.gid = env.scenario.free_group;
    spare.members = '0;
    spare.ranks.delete();
    spare.port_of.delete();
    for (int port = 0; port < MAX_PORTS; port++) spare.port_mask[port] = '0;
    for (int rank = 0; rank < 2; rank++) begin
      spare.ranks.push_back(rank);
      spare.port_of[rank] = rank % env.ports;
      spare.members[rank] = 1'b1;
      spare.port_mask[rank%env.ports][rank] = 1'b1;
    end

    expect_register(`KAY_REG_VERSION, VERSION_1_4, 32'hFFFF_FFFF, "VERSION");
    env.host.write_ok(`KAY_REG_INT_ENABLE, 1 << `KAY_INT_CMD_REFUSED);

    // Staged CFG2 keeps the exact flag beside the other fields
    for (int code = 0; code < 128; code += 19) begin
      env.host.write_cfg2(code | 32'hFFFF_FF80);
      expect_register(`KAY_REG_CFG2, (code | 32'hFFFF_FF80) & CFG2_FIELDS, 32'hFFFF_FFFF, "staged CFG2");
    end

    // Exact with another input format, another operator or quota 1 is
    // refused, and each context is taken without the flag
    foreach (others[index]) begin
      try_load(others[index], 2, 0, 4, 1, 0);
      try_load(others[index], 2, 0, 4, 0, 1);
    end
    for (int reduce = 1; reduce <= 2; reduce++) begin
      try_load(E5M2, 0, reduce, 4, 1, 0);
      try_load(E5M2, 0, reduce, 4, 0, 1);
    end
    try_load(E5M2, 1, 0, 1, 1, 0);
    try_load(E5M2, 1, 0, 1, 0, 1);

    // Exact E5M2 sums are taken at quota 2 and SLOTS, in every output format
    for (int out_fmt = 0; out_fmt <= 4; out_fmt++) try_load(E5M2, out_fmt, 0, out_fmt % 2 == 0 ? 2 : env.slots, 1, 1);

    // Every group of the scenario read back over another group's staging
    env.load_all();
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      kay_group_cfg other = env.scenario.groups[(index + 1) % env.scenario.groups.size()];
      env.host.write_cfg2(other.cfg2() ^ 32'h40);
      env.host.command(`KAY_CMD_READ, cfg.gid, value);
      if (value[1]) env.fail($sformatf("READ of group %0d refused", cfg.gid));
      expect_register(`KAY_REG_CFG2, cfg.cfg2(), CFG2_FIELDS, $sformatf("read-back CFG2 of group %0d", cfg.gid));
    end
    run_rest(50);
  endtask
endclass

// ----------------------------------------------------------------------------
// Contributions whose exact flag differs from their group's
// ----------------------------------------------------------------------------

class kay_test_exact_mismatch extends kay_test_exact;
  int sent_on[MAX_PORTS];
  int sent_to[GROUPS];

  function new(kay_env env);
    super.new(env);
  endfunction

  // Another reduce code in bits 74:72 and another entry's data, so that a
  // copy taken in error also spoils the result
  task send_odd(kay_member member, int chunk, int code, longint ready_time);
    kay_group_cfg cfg = member.cfg;
    kay_request request = new();
    kay_packet packet = env.scenario.contribution(cfg, member.rank, (chunk + 1) & 16'hFFFF);
    packet.beats[0][31:16] = chunk;
    packet.beats[0][74:72] = 3'(code);
    packet.chunk = chunk;
    request.member = member;
    request.chunk = chunk;
    request.raw = packet;
    request.fault = FAULT_REDUCE;
    request.ready_time = ready_time;
    request.extra = 1;
    member.driver.push(request);
    sent_on[member.port]++;
    sent_to[cfg.gid]++;
  endtask

  // First send of a good copy with an output format in bits 77:75, which
  // only a result from a parent engine is checked for
  function void plan_marked(kay_member member, int chunk, longint ready_time);
    kay_request request = new();
    kay_packet packet = env.scenario.contribution(member.cfg, member.rank, chunk);
    int index = member.cfg.index_of(chunk);
    packet.beats[0][77:75] = 3'($urandom_range(7, 1));
    member.state[index] = kay_member::PENDING;
    member.planned++;
    member.queued[index] = 1;
    request.member = member;
    request.chunk = chunk;
    request.raw = packet;
    request.ready_time = ready_time;
    member.driver.push(request);
  endfunction

  // Codes that differ from the group's only in the exact flag, and for an
  // exact group the exact flag with another operator
  function void odd_codes(kay_group_cfg cfg, output int codes[$]);
    codes.delete();
    if (cfg.exact()) codes = '{0, 5, 6};
    else codes.push_back((cfg.reduce & 3) | 4);
  endfunction

  virtual task body();
    int format_start[MAX_PORTS];
    int fault_start[GROUPS];
    int values[COUNTERS];
    int group_values[GROUP_COUNTERS];
    int codes[$];

    if (!enough_groups(1, 1)) return;
    env.calm = 0;
    env.load_all();
    for (int port = 0; port < env.ports; port++) begin
      env.host.read_counters(port, values);
      format_start[port] = values[`KAY_RSN_FORMAT];
    end
    foreach (env.scenario.groups[index]) begin
      env.host.read_group_counters(env.scenario.groups[index].gid, group_values);
      fault_start[env.scenario.groups[index].gid] = group_values[`KAY_GCNT_FAULT];
    end

    // Every member's odd copies of the first chunk go ahead of its good
    // copy, which carries an output format
    foreach (env.scenario.groups[group_index]) begin
      kay_group_cfg cfg = env.scenario.groups[group_index];
      int chunk = cfg.chunk_at(0);
      odd_codes(cfg, codes);
      foreach (cfg.ranks[slot]) begin
        kay_member member = env.member(cfg.gid, cfg.ranks[slot]);
        foreach (codes[index]) if (slot == 0 || index == 0) send_odd(member, chunk, codes[index], now);
        plan_marked(member, chunk, now);
      end
    end
    foreach (env.scenario.groups[index])
      wait_group_chunk(env.scenario.groups[index], env.scenario.groups[index].chunk_at(0), 5000);
    cycles(100);

    // The remaining chunks, with an odd copy ahead of a third of the good ones
    foreach (env.scenario.groups[group_index]) begin
      kay_group_cfg cfg = env.scenario.groups[group_index];
      odd_codes(cfg, codes);
      for (int index = 1; index < cfg.chunks; index++)
        foreach (cfg.ranks[slot]) begin
          kay_member member = env.member(cfg.gid, cfg.ranks[slot]);
          longint ready_time = now + 30 * index + $urandom_range(60, 0);
          if ($urandom_range(2, 0) == 0)
            send_odd(member, cfg.chunk_at(index), codes[$urandom_range(codes.size() - 1, 0)], ready_time);
          member.plan(cfg.chunk_at(index), ready_time);
        end
    end
    env.wait_members(200000);
    env.drain();

    // Counted as format on each port and for each group
    for (int port = 0; port < env.ports; port++) begin
      env.host.read_counters(port, values);
      if (values[`KAY_RSN_FORMAT] - format_start[port] != sent_on[port])
        env.fail($sformatf("port %0d: format counter went from %0d to %0d with %0d copies of another exact flag",
                           port, format_start[port], values[`KAY_RSN_FORMAT], sent_on[port]));
    end
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      env.host.read_group_counters(cfg.gid, group_values);
      if (group_values[`KAY_GCNT_FAULT] - fault_start[cfg.gid] != sent_to[cfg.gid])
        env.fail($sformatf("group %0d: fault counter went from %0d to %0d with %0d copies of another exact flag",
                           cfg.gid, fault_start[cfg.gid], group_values[`KAY_GCNT_FAULT], sent_to[cfg.gid]));
    end
    $display("exact mismatch: %0d copies with another exact flag or operator", sent_to.sum());
    env.check_end();
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask
endclass

// ----------------------------------------------------------------------------
// Test by name
// ----------------------------------------------------------------------------

function automatic kay_test kay_test_create_exact(string name, kay_env env);
  kay_test_exact_busy exact_busy;
  kay_test_exact_reuse exact_reuse;
  kay_test_exact_ecc exact_ecc;
  kay_test_exact_teardown exact_teardown;
  kay_test_exact_registers exact_registers;
  kay_test_exact_mismatch exact_mismatch;
  case (name)
    "exact_busy": begin
      exact_busy = new(env);
      return exact_busy;
    end
    "exact_reuse": begin
      exact_reuse = new(env);
      return exact_reuse;
    end
    "exact_ecc": begin
      exact_ecc = new(env);
      return exact_ecc;
    end
    "exact_teardown": begin
      exact_teardown = new(env);
      return exact_teardown;
    end
    "exact_registers": begin
      exact_registers = new(env);
      return exact_registers;
    end
    "exact_mismatch": begin
      exact_mismatch = new(env);
      return exact_mismatch;
    end
    default: return kay_test_create_queues(name, env);
  endcase
endfunction
