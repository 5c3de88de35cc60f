Wateree-SYNP design notes
=========================

These notes explain how the RTL is built, unit by unit, for a colleague who
has read the specification. The specification says what the ports do. This
document says how we get there and why some choices look the way they do.

Receive pipeline
----------------

Every unit on the receive path has a fixed latency and takes one record a
cycle, so nothing on that path ever stalls. The package ``wt_synp_pkg``
holds the timing contract as constants, counted in cycles after a frame's
first beat on MAC RX.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Step
     - Cycle
     - Unit
   * - Accepted beat with start of frame
     - 1
     - parser (``wt_rx_frame_track``)
   * - Header record
     - 6
     - parser (``wt_rx_realign``, ``wt_rx_header``)
   * - Policy result
     - 10
     - register unit (``wt_policy_match``)
   * - Option record
     - 16
     - parser (``wt_tcp_options``)
   * - Digest, filter lookup and cookie request issued
     - 36
     - flow hasher, verdict
   * - Filter hit
     - 44
     - cuckoo filter
   * - Cookie result
     - 56
     - cookie engine
   * - Decision
     - 58
     - verdict (``wt_verdict_classify``, ``wt_pending``)
   * - Steered beat
     - 60
     - verdict (``wt_delay_line``)
   * - Host RX
     - 64
     - host unit (``wt_host_fifo``)

Parser and realigner
~~~~~~~~~~~~~~~~~~~~

The realigner builds the 128-byte header window from the registered first
beat and the live second beat, zero-filled past TKEEP and past TLAST, so a
single-beat frame never sees the next frame's bytes. It then drops the VLAN
tags so that the IP header starts at byte 0, which leaves only the IPv4 or
IPv6 choice for the TCP header. The option parser is a start chain of five
stages with eight byte positions each. Every position already knows where
the next option would start if one started there, and a stage only settles
which of its positions really start an option and notes where MSS, window
scale and timestamp begin. The option bytes wait in a delay RAM meanwhile,
and the values are read from them at those positions in the last cycle. The
header record waits four cycles in a short delay pipe. The
checksum unit sums each beat as 32 masked 16-bit words on the frame's own
alignment and accumulates them per frame. Frame status leaves 6 cycles after
TLAST.

Flow hasher and cookie engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both are chains of ``wt_siphash_round``, one 64-bit half-round per stage.
The flow hasher runs 28 half-rounds over five message words, carrying each
word only until the stage that absorbs it. The cookie engine runs 16
half-rounds over two words. It samples the epoch, both keys and both MSS
tables once, at its input, and carries only the selected key's effect in the
SipHash state, so a rollover in mid-pipeline changes nothing for a packet
already inside. The MSS index search runs beside the first stages.

Cuckoo filter
~~~~~~~~~~~~~

The banks are 16 single-port RAMs of 2,048 words of 96 bits (two buckets a
word), eight per bank group. A lookup reads one bank in each group every
cycle and has absolute priority. Its pipeline samples the stash and the
victim register in the cycle of its bank reads and compares all of them
with the 8 slots. Commands run one at a time through the maintenance
engine (``wt_cuckoo_command``), which reads only banks the lookup leaves
free and writes whole words back. The relocation chain
(``wt_cuckoo_chain``) runs beside it with its own victim register and a
stash reservation, and a scoreboard (``wt_cuckoo_scoreboard``) keeps the two
off each other's words. Both engines hold the two words they read and
decode them through one module, ``wt_cuckoo_bucket``, which gives the slots,
the free slots, the bucket with more room and the word to write back with
one slot replaced. At most one engine writes in a cycle and the idle one
drives zeros, so the bank write data is an OR of the two.

A plain random walk turned out too weak near 95% load, because an insert
puts each fingerprint in the emptier of its two buckets, so a stored
fingerprint's other bucket has room only about 4% of the time. The chain
therefore hashes the four residents as their word arrives and, in the next
cycle, peeks at their other buckets in banks that nobody else uses that
cycle, then evicts a resident whose other bucket has room. The peeks take
no scoreboard entry and only steer the choice. An unstalled step takes 4
cycles.

The hash of the alternate bucket (``wt_cuckoo_alt``) is the largest piece
of logic in the filter, and there are five of them: one in the lookup and
four in the chain. The multiply by 0x9E3779B1 is written as eleven signed
digits, the negative ones as inverted fingerprints plus one constant row, so
a carry-save tree takes twelve rows to two. The last add is a ripple carry
because the flow maps a plus operator to a prefix adder several times as
large, and the ripple still fits the cycle. The command engine has no hash
of its own. It borrows the chain's first hash, which is free except in the
cycle a chain computes its pair and the cycle a bank word arrives, so a
command waits at most a cycle for it. A new chain computes the other bucket
of its first victim itself, one cycle after the insert hands it over.

The flush sweep (``wt_cuckoo_sweep``) clears all banks in parallel, word by
word, yielding to lookups, and every lookup reports a miss while a flush
runs. A sweep that took every bank each cycle and let the lookups skip
their reads would have saved about a thousand cells of per-bank counters,
but it made the bounded proof of lookup contents run out of time at depth
12, so we kept the per-bank sweep.

A completion is the command register of the engine with a status, and the
register does not change until the next command is taken. We therefore keep
only the status and take the next command once the completion has left,
which costs one cycle a command when ``cpl_ready`` is high.

Drains used to run only when no command was waiting, so a back-to-back
stream of inserts never gave the stash a chance. Near 95% load every insert
that needed a chain parked a victim, the stash filled up and inserts
started to fail. The command engine now keeps a turn flag that every
accepted command sets. While the flag is set, the engine is idle and the
stash is at its drain level, it holds ``cmd_ready`` low and asks the chain
engine for a drain, which starts as soon as the running chain ends. The
flag clears when that drain starts, and ``cmd_ready`` stays low until it
ends. Once a command waits behind it, the drain parks after a quarter of
its moves, like an insert chain that holds up another insert, so the hold
stays short at the specified command rate. An insert waiting for the chain
is not idle, so it still gets the next chain. With this rule a back-to-back
fill to 95% keeps the stash at 10 entries or fewer and fails no insert
(``filter_full_burst``, and ``top_measure_fill_fp`` at the top level).

Verdict and delay line
~~~~~~~~~~~~~~~~~~~~~~

Parse records wait in 64-deep 1R1W RAMs indexed by the arrival cycle rather
than in flop pipelines. Only the header fields that a later stage reads go
into them, and the classification stage gets just the flag bits. The
classification table is one registered stage after the cookie result, with
the pending table compared the cycle before and a bypass for an entry
written in the same cycle. Beats wait in a 64-deep RAM and are steered at
cycle 60 with the frame's decision. The frame status travels beside them as
three error bits in a shift register, and the TLAST beat picks them up when
it leaves.

The pending table is a 32-entry CAM. Each entry stores the member of its
bucket pair whose group bit is clear, so one compare covers both members.
New entries go round a ring, so the slot being written always holds the
oldest entry and no search for a free or old slot is needed. We used to
keep a 32-bit write time per entry and expire from the head of the ring,
which cost more than the rest of the verdict together. Now every entry has a
3-bit age that counts ticks of one shared prescaler, a quarter of
``PENDING_AGE`` each, and drops out by itself at its fifth tick. The price is
that an entry lives up to a quarter of ``PENDING_AGE`` longer than asked.

An insert compares its key against all entries once, in the cycle after
the filter reports it, and sends the slot number down a 31-cycle shift
register. Because the slot may be rewritten in the meantime, every slot has
a write count (one bit with 32 entries) and the removal only applies when
the count still matches. A full table can rewrite a slot at most once in
that window, since the ring needs 32 writes to come back to it.

Host unit, SYN-ACK builder and arbiter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host FIFO writes each admitted beat at once, and its read side follows
the write pointer two cycles late, which gives the fixed 4 cycles from the
steering stage to Host RX. The 256 beats sit in two 128-deep RAMs (one row
of macros each), split by the top address bit, and a registered one-hot
select picks the half that was read last. With one RAM of 256 words the
wrapper's row mux came out as two gates a bit. The metadata is kept only on
TLAST beats, without index and fingerprint, which the read side takes from
the digest. The cut
position is kept as a beat number and a byte count, and the TKEEP mask of
the cut beat is decoded from the count. The command and completion FIFOs
are 16 flop entries each with one-hot pointers. In the RAM wrapper they
would stay in flops, and a binary read mux over flops cost more than the
one-hot AND-OR select. The builder rewrites the SYN's first two beats
in the cycle after its first beat, with every output byte an AND-OR of a
few one-hot candidates decoded once from the six header layouts. It writes
the SYN-ACK's bytes into the queue in that cycle, and the bytes that can
hold a checksum into a second queue RAM one cycle later, once the sums are
folded. The SYN-ACK then waits until its SYN's status has arrived. The TCP checksum of the SYN-ACK is computed over
its new header and pseudo-header, which is exact because the SYN-ACK has no
payload. The IPv4 header checksum is updated incrementally. The arbiter
grants at frame boundaries with a two-entry skid buffer in front of MAC TX.

Register unit
~~~~~~~~~~~~~

The AXI4-Lite slave serves reads and writes independently. Policy entries
are staged and copied to the active table in one cycle. The policy match
compares all 16 active entries in parallel in its first stage, picks the
lowest match in the second and reads and updates that entry's rate meter in
the third, so the answer leaves 4 cycles after the request. Each entry
builds one 32-bit prefix mask, and each address word takes all bits, that
mask or nothing. A meter keeps the cycle its grace period ends and compares
it with a shared free-running count, instead of counting down. Counters are
64 bits with the carry into the upper half registered.
