// Slot view of the two held bank words and the word written back, shared by both engines
module wt_cuckoo_bucket #(
    localparam int unsigned GROUPS = 2,
    localparam int unsigned FP_W = wt_synp_pkg::FP_W,
    localparam int unsigned SLOTS = wt_synp_pkg::SLOTS,
    localparam int unsigned SLOT_SEL_W = $clog2(SLOTS),
    localparam int unsigned WORD_W = wt_synp_pkg::WORD_W
) (
    input  logic [    GROUPS-1:0][    WORD_W-1:0]           word,
    input  logic [    GROUPS-1:0]                           upper,
    input  logic                                            tie_group,
    output logic [    GROUPS-1:0][     SLOTS-1:0][FP_W-1:0] slot,
    output logic [    GROUPS-1:0]                           room,
    output logic [    GROUPS-1:0][SLOT_SEL_W-1:0]           empty_slot,
    output logic                                            roomier_group,
    input  logic                                            write_group,
    input  logic [SLOT_SEL_W-1:0]                           write_slot,
    input  logic [      FP_W-1:0]                           write_fp,
    output logic [    WORD_W-1:0]                           write_word
);

  localparam int unsigned BUCKET_W = wt_synp_pkg::BUCKET_W;
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);

  logic [GROUPS-1:0][BUCKET_W-1:0] bucket;
  logic [GROUPS-1:0][SLOTS-1:0] slot_empty;
  logic [GROUPS-1:0][COUNT_W-1:0] empty_count;

  // buckets, free slots and the lowest free slot
  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      bucket[g] = upper[g] ? word[g][WORD_W-1:BUCKET_W] : word[g][BUCKET_W-1:0];
      empty_count[g] = '0;
      empty_slot[g] = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        slot[g][s] = bucket[g][s*FP_W+:FP_W];
        slot_empty[g][s] = (slot[g][s] == '0);
        empty_count[g] = empty_count[g] + COUNT_W'(slot_empty[g][s]);
      end
      for (int unsigned s = SLOTS; s > 0; s--) begin
        if (slot_empty[g][s-1]) empty_slot[g] = SLOT_SEL_W'(s - 1);
      end
      room[g] = (slot_empty[g] != '0);
    end
  end

  // An insert or drain goes to the bucket with more free slots.
  assign roomier_group = (empty_count[1] > empty_count[0])
      || ((empty_count[1] == empty_count[0]) && tie_group);

  // one slot replaced, everything else of the word kept
  always_comb begin
    write_word = word[write_group];
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if ((upper[write_group] == 1'(h)) && (write_slot == SLOT_SEL_W'(s))) begin
          write_word[h*BUCKET_W+s*FP_W+:FP_W] = write_fp;
        end
      end
    end
  end

endmodule
