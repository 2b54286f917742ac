// ============================================================================
// kay_tb_parent.svh
// Parent engine of a reduction tree
// ============================================================================

// A parent engine takes the fp32 partial of a chunk from a leaf or
// intermediate engine and later returns the tree's result down the same port.
// Tree mode is not built, so no class implements this yet.
interface class kay_parent_engine;

  // Partial sum of one chunk, as it leaves the engine on the parent port
  pure virtual function void take_partial(int port, int group, int chunk, int rank, int count,
                                          bit [MAX_DATA_W-1:0] beats[$]);

  // Result packet the parent sends back for a chunk
  pure virtual task send_result(int port, int group, int chunk, bit [MAX_DATA_W-1:0] beats[$]);

  // Cycles the parent waits before answering, to test the parent timeout
  pure virtual function void set_delay(int cycles);

endclass
