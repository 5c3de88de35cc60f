// Stored state per tracked connection at 95% occupancy, from the configuration
module wt_state_bits_tb;
  import wt_synp_pkg::*;

  localparam wt_synp_cfg_t CFG = WT_CFG_FULL;
  localparam real LIMIT_BITS = 13.0;
  localparam real OCCUPANCY = 0.95;
  localparam int unsigned TILE_BITS = 2048 * 39;
  localparam int unsigned TILES = 2 * BANKS_PER_GROUP * 3;
  localparam int unsigned ENTRY_W = INDEX_W + FP_W;
  localparam int unsigned PENDING_STAMP_W = 4;

  initial begin
    longint unsigned buckets;
    longint unsigned slot_bits;
    int unsigned side_bits;
    longint unsigned connections;
    real per_connection;
    real installed;

    buckets = longint'(1) << CFG.index_w;
    slot_bits = buckets * SLOTS * FP_W;

    // stash entries with valid bits, victim register, pending entries with valid
    // bits, 3-bit ages and the insert hold bit
    side_bits = CFG.stash_entries * (ENTRY_W + 1) + (ENTRY_W + 1) +
        CFG.pending_entries * (ENTRY_W + 1 + PENDING_STAMP_W);
    connections = longint'(OCCUPANCY * real'(buckets * SLOTS));
    per_connection = real'(slot_bits + longint'(side_bits)) / real'(connections);
    installed = real'(TILES * TILE_BITS + side_bits) / real'(connections);

    $display("slots %0d, connections at 95%% %0d", buckets * SLOTS, connections);
    $display("stored bits %0d + %0d, %.3f bits per connection (limit %.1f)", slot_bits, side_bits,
             per_connection, LIMIT_BITS);
    $display("installed tile bits %0d in %0d tiles, %.2f bits per connection", TILES * TILE_BITS,
             TILES, installed);
    if (connections != 249037) $display("FAIL connection count %0d", connections);
    else if (per_connection > LIMIT_BITS) $display("FAIL %.3f bits per connection", per_connection);
    else $display("PASS state_bits %.3f bits per connection", per_connection);
    $finish;
  end

endmodule
