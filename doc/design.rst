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
     - parser (``wt_rx_realign``, ``wt_rx_header``, ``wt_rx_ip6_walk``)
   * - Policy result
     - 10
     - register unit (``wt_policy_match``)
   * - Option record
     - 12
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
IPv6 choice for the TCP header. The header decode registers its record once,
and the record then waits three cycles in flops. A RAM that shallow would be
built from flops as well, with a write enable and a read mux on every bit,
which costs about five times the cells of plain stages.

IPv6 extension headers are walked beside the decode (``wt_rx_ip6_walk``) in
the same cycle. Every header of the four walked kinds is a multiple of
8 bytes long. The second header can therefore only start 8 to 72 bytes
after the first one, and a TCP header whose flags lie inside the window
only 8 to 56 bytes after the fixed IPv6 header. The walk picks the second
header's first four bytes with a nine-way byte mux and the ports and flags
with a seven-way one, instead of realigning the window. For example, a
hop-by-hop header with *Hdr Ext Len* 1 followed by a fragment header puts
the TCP header 24 bytes after the fixed IPv6 header, the third of the seven
positions.

Three choices are ours where the specification is silent. When the second
header's next-header byte lies past the window, the walk fails. When the
offset of a second fragment header lies past the window, a later fragment
cannot be told from a first one, so the walk fails unless its next header
makes the frame not TCP either way. Bytes past the frame's end read as zero,
as for the IPv4 true-offset read, so a frame cut inside its extension
headers usually walks into a third header and fails, and one cut just before
the TCP flags reads them as zero.

Fragments add three ways to be possibly a SYN, and each costs only a few
gates in the decode cycle. An IPv4 first fragment compares the IP payload
length, which the decode already computes for the TCP length, with 20. For
an IPv6 first fragment the payload length must be compared with 20 plus the
extension header bytes. The TCP header can only sit at the seven walk
positions, so we compare the payload length with seven constants and select
the result with the same one-hot position that picks the flags. A later
fragment at offset 1 is caught by a compare of its offset, and the walk
marks an IPv6 later fragment as an exception when its next header is TCP or
an extension header. For example, an IPv4 first fragment with IHL 5 and
total length 39 holds 19 bytes of TCP header and is possibly a SYN whatever
its flags say, while one with total length 40 is possibly a SYN only when it
has SYN set.

Two more choices are ours. Behind a later fragment, every next header that
the walk knows counts as an extension header, including the seven that fail
the walk, so a later fragment followed by AH is possibly a SYN just as a
whole frame with AH is. An IPv6 fragment header with offset zero and M clear
(an atomic fragment) does not make a first fragment, so only the flags can
make such a frame possibly a SYN.

The option parser decodes all 40 byte positions as if an option started at
each, then walks them in a start chain of four stages with ten positions
each. Every position already knows where the next option would start, and a
stage only settles which of its positions really start an option and notes
where MSS, window scale and timestamp begin. Known kinds have a fixed
length, so their fit is checked against the header length at decode. An
unknown option only has to have its length byte inside, and its next-start
pointer saturates, so one that runs past the header leaves the chain pointer
beyond the header end, which the chain checks once at its end. The option
bytes wait in a delay RAM meanwhile, and the values are read from them at
those positions in the last cycle by byte shifters with one constant shift a
level, which keeps only the bytes read in the logic cone.

The checksum unit sums each beat as 32 masked 16-bit words on the frame's
own alignment and accumulates them per frame. The range is computed from
the live first beat on MAC RX and registered with it, so the beat is summed
in the cycle after it arrives and never held. An IPv4 header without options
is summed once from the realigned window (ten words). A header with options
goes through the frame accumulator instead, with the range set to the header
alone, since such a frame is an exception whose TCP checksum is never
checked. Frame status leaves 6 cycles after TLAST.

Flow hasher and cookie engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both are chains of ``wt_siphash_round``, one 64-bit half-round per stage.
The flow hasher runs 28 half-rounds over five message words, carrying each
word only until the stage that absorbs it. The cookie engine runs 16
half-rounds over two words. It samples the epoch, both keys and both MSS
tables once, at its input, and carries only the selected key's effect in the
SipHash state, so a rollover in mid-pipeline changes nothing for a packet
already inside. The MSS index search runs beside the first stages.

A few details save area in both. The initial v2 differs from the initial v0
only in constant bits, so the load stage keeps three lanes and derives v2
with inverters. The last half-round is folded as it is computed. Its sum
v0 + v3 lands in both v0 and v3 and cancels in the fold, so we never form
it, and v0 of the stage before has no reader left. The cookie keeps only the
22 MAC bits of that fold. The flow hasher has one cycle to spare under
``L_HASH``, which we spend as a 64-bit register after the fold, the narrowest
point of the pipeline. We keep the load stage. Merging it into the first
half-round removes 192 flops, but synthesis then maps that stage to far more
logic, and the hasher alone came out about 2,500 cells larger.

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
off each other's words. A plain random walk turned out too weak near 95%
load, because an insert puts each fingerprint in the emptier of its two
buckets, so a stored fingerprint's other bucket has room only about 4% of
the time. The chain therefore hashes the four residents as their word
arrives and, in the next cycle, peeks at their other buckets in banks that
nobody else uses that cycle, then evicts a resident whose other bucket has
room. The peeks take no scoreboard entry and only steer the choice. An
unstalled step takes 4 cycles. The flush sweep (``wt_cuckoo_sweep``) clears all
banks in parallel, word by word, yielding to lookups.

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
payload. The TCP sum is a carry-save tree of 51 words with end-around
carry. A register cuts it after three levels, at 16 words, and the rest of
the tree runs in the cycle of the late bytes together with the fold, so the
window cycle holds only the rewrite and the first levels. The IPv4 header
checksum is updated incrementally.

The arbiter grants at frame boundaries and keeps the outgoing beat in one
register, which takes a new beat whenever MAC TX takes the old one. The
ready of Host TX and of the builder queue therefore follows
``mac_tx_tready`` through a few gates. A two-entry skid buffer would
register that path as well, but costs another 578 flops and the mux in
front of them.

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
