// ============================================================================
// kay_tb_member.svh
// Member endpoint of one group
// ============================================================================

typedef class kay_port_driver;

class kay_member;
  localparam int PENDING = 0;
  localparam int DONE = 1;
  localparam int ABANDONED = 2;

  kay_group_cfg   cfg;
  int             rank;
  int             port;
  kay_port_driver driver;

  // Start of the member's stream and its spacing between first sends
  longint         skew;
  int             spacing;

  // Retry behaviour
  int             late_permille;

  // A dropped packet gets no answer, so a member sends a chunk again when
  // nothing has come back for this many cycles (0 leaves it waiting)
  int             resend_after;
  longint         last_touch[int];
  int             busy_delay_min = 40;
  int             busy_delay_max = 300;
  int             abort_delay_min = 2;
  int             abort_delay_max = 40;

  // Chunk states and queued requests per chunk index
  int             state[int];
  int             queued[int];
  bit             started[int];
  int             planned;
  int             resolved;
  int             outstanding;
  int             busy_seen;
  int             abort_seen;
  int             drain_seen;
  int             results_seen;

  function new(kay_group_cfg cfg, int rank, kay_port_driver driver);
    this.cfg = cfg;
    this.rank = rank;
    this.port = cfg.port_of[rank];
    this.driver = driver;
  endfunction

  function bit finished();
    return resolved == planned;
  endfunction

  function void reset();
    state.delete();
    queued.delete();
    started.delete();
    last_touch.delete();
    planned = 0;
    resolved = 0;
    outstanding = 0;
  endfunction

  // Queue the first send of a chunk. In an all-gather group only the owner
  // sends; the other members wait for the result.
  function void plan(int chunk, longint ready_time);
    int index = cfg.index_of(chunk);
    if (state.exists(index)) return;
    state[index] = PENDING;
    planned++;
    if (!sends(chunk)) return;
    void'(queue(chunk, ready_time, FAULT_NONE, 0, 0));
  endfunction

  function bit sends(int chunk);
    return !cfg.gather() || cfg.owner(chunk) == rank;
  endfunction

  function kay_request queue(int chunk, longint ready_time, kay_fault_e fault, bit resend, bit extra);
    kay_request request = new();
    int index = cfg.index_of(chunk);
    request.member = this;
    request.chunk = chunk;
    request.ready_time = ready_time;
    request.fault = fault;
    request.resend = resend;
    request.extra = extra;
    if (!extra) queued[index] = (queued.exists(index) ? queued[index] : 0) + 1;
    driver.push(request);
    return request;
  endfunction

  function void sent(kay_request request);
    int index = cfg.index_of(request.chunk);
    if (request.extra) return;
    queued[index]--;
    last_touch[index] = now;
    if (!started.exists(index)) begin
      started[index] = 1;
      outstanding++;
    end
  endfunction

  function bit waiting(int chunk);
    int index = cfg.index_of(chunk);
    return state.exists(index) && state[index] == PENDING;
  endfunction

  function bit has_queued(int chunk);
    int index = cfg.index_of(chunk);
    return queued.exists(index) && queued[index] > 0;
  endfunction

  // --------------------------------------------------------------------------
  // Answers from the engine
  // --------------------------------------------------------------------------

  function void touch(int chunk);
    last_touch[cfg.index_of(chunk)] = now;
  endfunction

  function void poll();
    if (resend_after == 0) return;
    foreach (state[index])
      if (state[index] == PENDING && started.exists(index) && !(queued.exists(index) && queued[index] > 0) &&
          now - last_touch[index] > resend_after) begin
        last_touch[index] = now;
        void'(queue(cfg.chunk_at(index), now, FAULT_NONE, 1, 0));
      end
  endfunction

  function void on_busy(int chunk);
    touch(chunk);
    busy_seen++;
    if (waiting(chunk) && !has_queued(chunk))
      void'(queue(chunk, now + $urandom_range(busy_delay_max, busy_delay_min), FAULT_NONE, 1, 0));
  endfunction

  // Every chunk sent and still without a result goes again; returns the
  // number of copies queued
  function int on_busy_all();
    int resent = 0;
    busy_seen++;
    foreach (state[index])
      if (state[index] == PENDING && started.exists(index) && !(queued.exists(index) && queued[index] > 0)) begin
        last_touch[index] = now;
        void'(queue(cfg.chunk_at(index), now + $urandom_range(busy_delay_max, busy_delay_min), FAULT_NONE, 1, 0));
        resent++;
      end
    return resent;
  endfunction

  // Returns 1 when the chunk is sent again
  function bit on_abort(int chunk);
    touch(chunk);
    abort_seen++;
    if (!waiting(chunk) || has_queued(chunk)) return 0;
    void'(queue(chunk, now + $urandom_range(abort_delay_max, abort_delay_min), FAULT_NONE, 1, 0));
    return 1;
  endfunction

  function void on_draining(int chunk);
    drain_seen++;
    settle(chunk, ABANDONED);
  endfunction

  function void on_result(int chunk);
    results_seen++;
    settle(chunk, DONE);
    if (late_permille > 0 && sends(chunk) && $urandom_range(999, 0) < late_permille)
      void'(queue(chunk, now + $urandom_range(60, 0), FAULT_LATE, 0, 1));
  endfunction

  // A reduce-scatter member that does not own the chunk gets no result, and
  // its chunk is finished when the owner's result is seen
  function void on_owner_result(int chunk);
    settle(chunk, DONE);
  endfunction

  // The group is gone: nothing more of it is sent or awaited
  function void abandon_all();
    for (int index = 0; index < cfg.chunks; index++) begin
      int chunk = cfg.chunk_at(index);
      if (!state.exists(index)) begin
        state[index] = ABANDONED;
        planned++;
        resolved++;
      end else begin
        settle(chunk, ABANDONED);
      end
    end
  endfunction

  function void settle(int chunk, int final_state);
    int index = cfg.index_of(chunk);
    if (!waiting(chunk)) return;
    state[index] = final_state;
    resolved++;
    if (started.exists(index)) outstanding--;
    driver.cancel(this, chunk);
    queued[index] = 0;
  endfunction
endclass
