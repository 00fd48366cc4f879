Unit interfaces
===============

This is the contract between the units of ``ogc_top``. Every unit is one
module with the prefix ``ogc_``, and the names below are its port names. All
handshakes use valid and ready. The payload is held stable while valid is high
and ready is low, and a transfer happens in a cycle where both are high. Valid
falls without a transfer only where an abort withdraws an offer, which the
sections below state for the job offers of ``ogc_jobq`` and the rows of
``ogc_rrec``. A pulse is high for exactly one cycle. RAM reads have one cycle
of latency.
``AW`` is the build's ``ADDR_WIDTH``. Widths and codes come from
``rtl/ogc_defines.vh``.

.. code-block:: text

       s_axil --> ogc_regs <--> ogc_jobq <------------------> ogc_enc
                                   |   \                        |  |
                                   |    ogc_seq -- ogc_rrec     |  |
                                   |     |   |        |         |  |
                                   |     |  ogc_dec   |   ogc_froz |
                                   v     v            v            v
                                 ogc_dma (clients: jobq, rrec, comb, result, enc) --> m_axi

Reset of the units
------------------

``ogc_top`` registers ``rst_n`` in one flop, ``rst_n_reg``, and every unit
takes ``rst_n_reg`` as its ``rst_n``. The port then drives one flop, and no
register of a unit has a hold path from it. The units leave reset one cycle
after the port, so the top gates each valid and ready output with both
``rst_n`` and ``rst_n_reg``. In the first reset cycle the units still run,
and what they do then is cleared in the next cycle and never reaches a port.

Build parameters of the units
-----------------------------

``ogc_top`` hands the build parameters down. ``ogc_jobq`` and ``ogc_regs``
take ``ENABLE_ENC``, ``ENABLE_COMB`` and ``MAX_L`` as the top does.
``ogc_froz`` takes ``ENABLE_ENC``, because its downlink construction serves
the encoder and the search and nothing else. ``ogc_seq`` and ``ogc_dec`` take
``ENABLE_SRCH``, which the top sets to 1 exactly when ``ENABLE_ENC`` is 1.

With ``ENABLE_ENC`` = 0 every unit leaves out the logic that serves only the
search, and its ports stay as listed below. A search output of such a unit
(``dec_job_search``, the entry read data, ``dec_done_hits``,
``dec_done_early``, ``verdict_rnti``, ``verdict_early`` and the search
events) is driven 0, and a search input is not read. ``ogc_jobq`` never
dispatches a search job in such a build, because opcode 4 is ``INVALID``
there.

DMA client ports
----------------

``ogc_dma`` has five clients (``OGC_CLIENT_*``), each with one read and one
write port. In ``ogc_dma`` the per-client signals are packed buses, with
client c at bits ``[c*W +: W]``. A client that does not use a port ties its
valid low and its ready high.

.. list-table:: Read port of one client
   :header-rows: 1

   * - Signal
     - Dir (client view)
     - Width
     - Meaning
   * - ``rd_cmd_valid``, ``rd_cmd_ready``
     - out, in
     - 1
     - Command handshake
   * - ``rd_cmd_addr``
     - out
     - AW
     - Byte address, any alignment
   * - ``rd_cmd_len``
     - out
     - 16
     - Length in bytes, 1 to 65,535
   * - ``rd_data_valid``, ``rd_data_ready``
     - in, out
     - 1
     - Data handshake
   * - ``rd_data``
     - in
     - 128
     - The command's bytes in order from bit 0 of its first beat. A command
       gives ceil(len / 16) beats. Unused bytes of the last beat are 0.
   * - ``rd_data_last``
     - in
     - 1
     - Last beat of the command
   * - ``rd_data_err``
     - in
     - 1
     - Valid with ``rd_data_last``: a burst of the command had an error response

A client may issue its next command before the data of the previous one has
arrived. Commands of one client are served in order. The DMA holds a receive
buffer per client and issues a read burst only when the buffer has room for
every beat of it, so a client that holds ``rd_data_ready`` low stalls only
itself.

.. list-table:: Write port of one client
   :header-rows: 1

   * - Signal
     - Dir (client view)
     - Width
     - Meaning
   * - ``wr_cmd_valid``, ``wr_cmd_ready``
     - out, in
     - 1
     - Command handshake
   * - ``wr_cmd_addr``
     - out
     - AW
     - Byte address, any alignment
   * - ``wr_cmd_len``
     - out
     - 16
     - Length in bytes, 1 to 65,535
   * - ``wr_data_valid``, ``wr_data_ready``
     - out, in
     - 1
     - Data handshake
   * - ``wr_data``
     - out
     - 128
     - The bytes in order from bit 0 of the first beat, ceil(len / 16) beats
   * - ``wr_data_last``
     - out
     - 1
     - Last beat of the command
   * - ``wr_done_valid``
     - in
     - 1
     - Pulse once per command, in command order, after every burst of it is answered
   * - ``wr_done_err``
     - in
     - 1
     - With ``wr_done_valid``: a burst of the command was answered with an error

The DMA gathers the data of a write burst before it issues the burst's
address, so a slow client never holds the W channel.

Once a write command has been accepted, its client owes the DMA every beat
of it. These are ceil(len / 16) beats, with ``wr_data_last`` on the last one
and on no other. There is no cancel. A job that is aborted or fails while its
command is open still delivers the rest of the command's own data, and waits
for the command's ``wr_done_valid`` before it completes. A client raises
``wr_data_valid`` only while it owes a beat. Only commands accepted in earlier
cycles count, so a beat is never offered in the cycle of its own command
handshake. It issues a command only when it can supply all of its data
without waiting on a later command or on the completion of its own job.
While a client owes beats, ``wr_data_valid`` is never low for more than 64
cycles in a row. The encoder is the slowest writer. Its rate matching takes
N / 32 coded bits a cycle, so a beat takes at most 32 cycles, or 36 for the
single beat of a codeword at N = 64 (E of at most 72). The bound checker of
``ogc_dma`` asserts each of these rules for each client and prints the
longest wait of each client at the end of a run. ``make test-top-enc-mix``
reports 35 cycles for the encoder.

The DMA also has the ports ``rd_err_event`` and ``wr_err_event``, which pulse
once per burst answered with an error and feed the counters in ``ogc_regs``.

A build passes the masks ``RD_CLIENTS`` and ``WR_CLIENTS`` (one bit per
client, all set by default) to say which ports exist. A client without a port
sees its ``rd_cmd_ready``, ``rd_data_valid``, ``wr_cmd_ready`` and
``wr_data_ready`` held low. ``ogc_top`` builds the read ports of the job
queues, rate recovery, the combining store and the encoder, and the write
ports of the job queues, the combining store, the result writer and the
encoder. The ports of the combining store and the encoder exist only in a
build that has those units.

The receive buffers are partitions of one RAM, sized by the parameter
``RD_BUF_DEPTHS`` (8 bits per client, each a power of two of at least 16
beats, or 0). A client without a read port gets no share, so the RAM holds
128 beats in the default build and 80 in the small one. The shares are below.

.. list-table:: Receive-buffer shares
   :header-rows: 1

   * - Client
     - Beats
   * - ``OGC_CLIENT_JOBQ``
     - 16
   * - ``OGC_CLIENT_RREC``
     - 64
   * - ``OGC_CLIENT_COMB``
     - 32
   * - ``OGC_CLIENT_RES``
     - 0
   * - ``OGC_CLIENT_ENC``
     - 16

Each client's data leaves through an output queue of one or two beats, set
by ``RD_OUT_DEPTHS`` (2 bits per client). With two beats a client can take
one beat a cycle, and with one beat, one beat every other cycle. The default
gives two beats to ``OGC_CLIENT_RREC``, the one client that streams long
buffers, and one beat to the other readers.

One realign stage serves all read clients, one step a cycle. It joins the
bytes of the beat read before (the carry) with those of the new beat, and
the carry is kept for the client whose read was the last one. That client
keeps the stage for up to 16 steps while it has work. When the stage turns to
another client in the middle of an unaligned command, that client first reads
its carried beat from the buffer again, which costs one cycle. The buffer
entry of a carried beat is given back only once the beat after it has been
read, so a burst of an unaligned command on a 16-beat share has at most 15
beats. An error response on any beat of a command is flagged on the
command's last beat.

Write bursts take slots of 16 beats from a pool of eight, granted round robin
per burst. The data of the clients that hold a slot is taken round robin, one
beat a cycle in all, and a burst's address is issued when its slot is full.
Each client beat is stored rotated to the buffer's start offset, and the W
channel takes the lanes below that offset from the entry read before. A burst
that continues an unaligned command after another client's burst went out on
the W channel first reads the last entry of its own previous burst again,
which costs one W cycle. That slot is freed only then.

A read command is accepted while up to two earlier commands of the same
client still wait for their data. An unaligned command costs one idle cycle
of the client's data port before its first beat. A write command is accepted
once the address of the last burst of the client's previous command has been
issued, and its ``wr_done_valid`` follows later. Data of one client is
written to memory in command order. Because a read may pass a write of
another client, or an unanswered write of its own, a client that reads back
what it wrote must wait for ``wr_done_valid``.

``wr_data_ready`` and the DMA's choice of the next receive-buffer read depend
in the same cycle on ``wr_data_valid`` and ``rd_data_ready``. As on every
handshake here, a client must not make a valid depend on a ready.

Registers and job queues
------------------------

.. list-table:: ogc_regs to ogc_jobq
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``ring_base``
     - 4 AW
     - Ring r base at ``[r*AW +: AW]``, low 6 bits 0
   * - ``ring_log2size``
     - 16
     - Ring r at ``[4r +: 4]``
   * - ``ring_prod``
     - 32
     - Ring r producer index at ``[8r +: 8]``
   * - ``ring_enable``
     - 4
     - Enable bits
   * - ``ring_enable_set``
     - 4
     - Pulse when software writes 1 to a ring's enable (clears its halt)
   * - ``cq_base``, ``cq_log2size``, ``cq_cons``
     - AW, 4, 10
     - Completion ring
   * - ``abort_req_valid``, ``abort_req_ring``, ``abort_req_index``
     - 1, 2, 8
     - Pulse on a write to ``ABORT_REQ``, in the cycle the write takes effect

.. list-table:: ogc_jobq to ogc_regs
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``ring_cons``
     - 32
     - Ring r consumer index at ``[8r +: 8]``
   * - ``ring_halted``, ``ring_fatal``
     - 4, 1
     - ``RING_STATUS`` bits
   * - ``cq_prod``
     - 10
     - Completion producer index
   * - ``cpl_event``, ``cpl_status``
     - 1, 4
     - Pulse when a record is written and ``CQ_PROD`` advances, with its status
   * - ``halt_event``
     - 4
     - Pulse when a ring halts on a fetch error
   * - ``fatal_event``
     - 1
     - Pulse when a completion write fails
   * - ``fetch_err_event``
     - 1
     - Pulse per descriptor read answered with an error
   * - ``abort_status``, ``abort_done_event``
     - 2, 1
     - ``ABORT_STATUS`` and its completion pulse
   * - ``abort_req_ready``
     - 1
     - ``ogc_jobq`` can take an abort request. ``ogc_regs`` holds a write
       to ``ABORT_REQ`` while it is low.

``ogc_regs`` also takes ``dec_cycles_valid`` (pulse), ``dec_cycles`` (32)
and ``retry_event`` (pulse as a second pass starts) and ``short_event``
(pulse at a short-code decision) from ``ogc_seq``,
and ``srch_ent_event``, ``srch_early_event`` and ``srch_hit_event`` (pulses
at a search entry's verdict, the last two with the first when it stopped
early or hit),
``rd_err_event`` and ``wr_err_event`` from ``ogc_dma``, and gives
``comb_base``, ``comb_timeout`` and ``slot_tick`` to ``ogc_comb``.

The eight completion counters (``CNT_STATUS``), ``CNT_RETRY``, the three
search counters and ``CNT_SHORT`` sit in a 16 × 32 RAM, at the words of their
register offsets (0 to 7, 11, 12 to 14 for ``CNT_SRCH_ENT``,
``CNT_SRCH_EARLY`` and ``CNT_SRCH_HIT``, and 15 for ``CNT_SHORT``). A sweep
of 16 cycles after reset clears words 0 to 15, and a counter read in that
time returns 0. ``short_event`` is held in a one-count flag like
``retry_event`` and takes the RAM after the search flags. Short-code
decisions are at least one LLR beat and the decision time apart. An increment reads its word and
writes it back incremented in the next cycle, so all thirteen counters share
one incrementer. A ``cpl_event`` takes the RAM in its own cycle, which is
safe because a completion has only one status. ``retry_event`` and the three
search pulses are each held in a one-count flag. In every cycle without a
``cpl_event`` after the sweep, the first held flag in the order retry,
entry, early stop, hit, short-code decision takes the RAM. A register read
waits while a RAM counter is updated or a flag is held, and a clear of a RAM
counter waits while an increment is written.

``ogc_regs`` copies the write address, data and strobes into holding
registers in the first cycle that both AW and W are offered, and raises
``s_axil_awready`` and ``s_axil_wready`` from the held copy in a later
cycle. Every register, pulse and counter clear is written from the copy,
which equals what the port still offers because AXI holds it until the
handshake. ``ogc_regs_chk`` asserts that equality at every handshake.

The held flags keep the clear-first rule of the register map. A clear taken
in the cycle of an event leaves 1, and a clear taken while an earlier event
of that counter is still held drops it, because that event came first. An
event that arrives after the sweep is held only behind a ``cpl_event`` or
another held flag, so one search verdict, whose pulses come together, takes
three RAM cycles. A flag holds one count, so a second event of the same
counter while it is set would be lost. That needs a RAM write on every
cycle from one event to the next, whereas retries are a decode pass apart,
search verdicts an entry decode apart, and only one completion-record write
is open at a time. ``ogc_regs_chk`` asserts that it never happens, and that
``srch_early_event`` and ``srch_hit_event`` come only with
``srch_ent_event`` and never together.

The three search counters and their held flags are built only with
``ENABLE_ENC`` = 1. With ``ENABLE_ENC`` = 0 the search pulses are not read,
words 12 to 14 are never written or read, and ``CNT_SRCH_ENT``,
``CNT_SRCH_EARLY`` and ``CNT_SRCH_HIT`` read 0 through the select of the error
counters. A write to them is answered ``OKAY`` and changes nothing. The sweep
still clears all 16 words in 16 cycles, and only the retry and short-code
flags are held.

The three error counters sit in flops. Their events can fall in one cycle, so
each has its own incrementer, and a clear in the cycle of an increment leaves 1.

Context registers are read from ``ogc_comb`` through ``stat_rd_en``
(pulse), ``stat_rd_ctx`` (5 bits) and ``stat_rd_word`` (1 bit).
``stat_rd_word`` is 0 for ``COMB_CTX_STATE`` and 1 for ``COMB_CTX_TICK``.
``stat_rd_data`` (32 bits) is valid in the next cycle. In the small build
``ogc_regs`` reads 0 for these registers.

Dispatch and completion
-----------------------

.. list-table:: Decode jobs, ogc_jobq to ogc_seq
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``dec_job_valid``, ``dec_job_ready``
     - 1
     - Handshake. ``ogc_seq`` is ready when it can take a job into a free channel-buffer slot.
   * - ``dec_job_id``
     - 4
     - Job table entry, returned with the completion
   * - ``dec_job_a``, ``dec_job_e``
     - 11, 14
     - A and E
   * - ``dec_job_seg``, ``dec_job_k``, ``dec_job_npc``
     - 1, 11, 2
     - Segmented flag, K of one codeword (payload and CRC bits, without
       parity-check bits) and n_PC, from ``ogc_uci_code``. The CRC is CRC11
       when n_PC is 0 and CRC6 when it is 3.
   * - ``dec_job_log2l``, ``dec_job_ibil``, ``dec_job_scale``, ``dec_job_adapt``,
       ``dec_job_leaf``
     - 2, 1, 3, 1, 1
     - Descriptor fields
   * - ``dec_job_comb_op``, ``dec_job_comb_ctx``
     - 2, 5
     - Descriptor fields
   * - ``dec_job_in_addr``, ``dec_job_out_addr``
     - AW, AW
     - Buffer addresses
   * - ``dec_job_short``
     - 1
     - The job is a short-code decode (A from 1 to 11)
   * - ``dec_job_qm``
     - 4
     - ``QM`` of the descriptor, valid with ``dec_job_short`` and A of 1 or 2

Only validated jobs are dispatched. ``ogc_jobq`` completes invalid
descriptors itself. A short-code decode is dispatched like a polar decode,
in the same order, with ``dec_job_seg``, ``dec_job_adapt``,
``dec_job_comb_op`` and ``dec_job_search`` 0. Its ``dec_job_k``,
``dec_job_npc``, ``dec_job_log2l``, ``dec_job_ibil``, ``dec_job_leaf`` and
``dec_job_comb_ctx`` are not read.

With ``ENABLE_ENC`` = 1 a search job (opcode 4) is dispatched on the same
port with these fields beside the others: ``dec_job_a`` carries ``A0``,
``dec_job_log2l``, ``dec_job_leaf`` and ``dec_job_scale`` their fields, and
``dec_job_seg``, ``dec_job_adapt``, ``dec_job_ibil`` and ``dec_job_comb_op``
are 0.

.. list-table:: Search fields, ogc_jobq to ogc_seq
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``dec_job_search``
     - 1
     - The job is a search
   * - ``dec_job_full``
     - 1
     - ``FULL``
   * - ``dec_job_a1``
     - 11
     - ``A1``
   * - ``dec_job_nent``
     - 4
     - ``NENT``, 1 to 14
   * - ``dec_job_nrnti``
     - 3
     - ``NRNTI``, 1 to 4
   * - ``dec_job_rnti``
     - 64
     - RNTI r in bits 16 r + 15 to 16 r, 0 at and above ``NRNTI``
   * - ``srch_rd_en``, ``srch_rd_id``, ``srch_rd_ent``
     - 1, 4, 4
     - From ``ogc_seq``: read entry ``srch_rd_ent`` of job ``srch_rd_id``
       (any job that ``ogc_seq`` holds)
   * - ``srch_rd_data``
     - 11
     - The entry, valid in the cycle after ``srch_rd_en``: bits 6:0
       ``CCE``, bits 9:7 ``ALC``, bit 10 ``SEL``

The entries are stored at fetch and stay readable from dispatch until the
job's completion is taken. ``ogc_jobq`` accepts ``srch_rd_en`` in any cycle.

The search fields above and the entry store below exist only with
``ENABLE_ENC`` = 1. With ``ENABLE_ENC`` = 0 ``ogc_jobq_check`` marks every opcode 4 descriptor
invalid, so it completes ``INVALID`` after its own fetch and is never
dispatched. ``ogc_jobq_search`` and the search-field store are not
instantiated, the search fields, ``dec_job_a1`` and ``srch_rd_data`` are 0,
and ``srch_rd_en``, ``srch_rd_id``, ``srch_rd_ent``, ``dec_done_hits`` and
``dec_done_early`` are not read.

Search entries
~~~~~~~~~~~~~~

Every descriptor is fetched whole, so the entries of a search arrive in
beats 2 and 3 of its fetch without a read of their own. ``ogc_jobq_search``
stores them there in a RAM beside the job table, which was chosen over a
second read of the ring slot when the job starts. That read would need a
read command per job, a flop buffer of 154 entry bits for every search that
``ogc_seq`` holds, and a ``READ_ERR`` path after dispatch. The RAM takes
two ``fakeregfile_32x46`` macros, and ``ogc_jobq_search`` with its entry
checks measured 481 cells in the default build (``make synth-default``).
The entry RAM has 32 rows of 88 bits (one read and one write port). Row 2 id
holds entries 0 to 7 of job id and row 2 id + 1 entries 8
to 13, each packed as on ``srch_rd_data``. A read fetches the row of
``srch_rd_ent`` and picks the entry from it in the next cycle by a
registered lane number. Nothing else reads the RAM, and a job's rows are
written only when its table entry is fetched into again, after its
completion, so a read is taken in any cycle.

The fields that dispatch needs beyond those of a decode (``FULL``,
``NENT``, ``NRNTI`` and RNTIs 1 to 3, 57 bits with the search flag) go into
a third store of ``ogc_jobq_dispatch``, 16 rows of 57 bits, written with the
last beat. The RNTIs at and above ``NRNTI`` are written as 0, and a decode
writes every field 0. At 57 bits or more the RAM wrapper places 16 rows in
two macros, where 56 bits would be flops. The store is read only when a
decode is taken for dispatch, so its read data holds through the offer and
drives the search fields directly. ``A1`` is the low part of the stored
``E`` field and RNTI0 the stored RNTI. A search stores ``ADAPT``, ``IBIL``
and ``COMB_OP`` as 0, so it never waits on a combining context, and
``dec_job_seg`` is 0 for it even when an unselected ``A0`` would segment.

``ogc_jobq_check`` checks ``NENT``, ``NRNTI`` and L with the first beat and
rates both sizes: outside 12 to 140, and above 84 (the AL 1 limit, since
any size up to 140 fits from AL 2). ``ogc_jobq_search`` checks the eight
entries of beats 2 and 3 in parallel, each only if its index is below
``NENT``: ``ALC`` above 4, ``CCE`` + AL above 128, and the selected size's
two ratings. A failing entry marks the job invalid at the commit (beat 2) or
the last beat (beat 3). The jobs of a burst are released after its last beat,
so no search is released before all of its entries are checked.

Parts and stores
~~~~~~~~~~~~~~~~

``ogc_jobq`` holds the job table and the ring counters. Its parts are
``ogc_jobq_fetch`` (descriptor reads), ``ogc_jobq_check`` (validation),
``ogc_jobq_search`` (search entries and their checks, only with
``ENABLE_ENC`` = 1),
``ogc_jobq_dispatch`` (descriptor stores, the search-field store with
``ENABLE_ENC`` = 1, waiting queues
per ring and engine, and the offers to the engines), ``ogc_jobq_abort``
with ``ogc_jobq_abort_bits``, and ``ogc_jobq_cpl`` (completion records,
with the tag and engine-result stores).

``ogc_jobq`` keeps the abort bits of jobs still in the rings (one per ring
index, 1,024 in all) in a 32 × 32 RAM. Because the RAM has no reset, the
bits are cleared by a sweep of 32 cycles after every reset, and no
descriptor read is issued and no abort request is acted on before it ends.
An abort and the clearing read of a fetched descriptor update the RAM by
read, modify and write over two cycles. The abort unit does not act while a
descriptor waits for its third beat (the one that commits it) or in the
cycle after a commit, so two updates are at least two cycles apart and each
read sees the write before it.

``ogc_jobq`` decodes the index mask of each ring size once and hands the
masks to the fetch, abort and completion parts.

The UCI rule (segmentation, CRC length, K and n_PC) is written once, in
``ogc_uci_code``. ``ogc_jobq_check`` uses it to validate a fetched
descriptor and ``ogc_jobq_dispatch`` uses it on the dispatched job.

``ogc_comb`` gives ``comb_busy`` (32, one bit per context) to ``ogc_jobq``.
A decode with ``COMB_OP`` not 0 whose context bit is set is not dispatched,
and the dispatcher goes on with the decodes of other rings. ``ogc_comb``
sets a context's busy bit in the cycle after the dispatch handshake of a job
that names it (``claim_valid``, ``claim_ctx``, driven in ``ogc_top`` from
``dec_job_valid``, ``dec_job_ready``, ``dec_job_comb_op`` and
``dec_job_comb_ctx``). In the small build ``comb_busy`` is 0.
``ogc_jobq`` checks the busy bit in the cycle it reads the decode out of its
descriptor store, and offers the decode only if the bit is low. A ring held
behind a busy context is tried again every 16 cycles.

With ``ENABLE_ENC`` = 1 both engines read the descriptor store, so each keeps
its own copy of the fields it is offered, taken in the cycle after its read.
With ``ENABLE_ENC`` = 0 an encode is invalid, so the encode queues and the
encode offer are not built and ``enc_job_valid`` stays low. Only decodes read
the store there, and a decode is offered straight from its read data, which
holds from one decode read to the next and so covers the offer and its
handshake.

.. list-table:: Decode completion, ogc_seq to ogc_jobq
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``dec_done_valid``, ``dec_done_ready``
     - 1
     - Handshake, after every write of the job is answered
   * - ``dec_done_id``
     - 4
     - Job table entry
   * - ``dec_done_status``
     - 4
     - ``OK``, ``CRC_FAIL``, ``READ_ERR``, ``WRITE_ERR``, ``ABORTED`` or ``COMB_ERR``
   * - ``dec_done_crc``, ``dec_done_seg``
     - 2, 1
     - CRC pass per codeword, segmented flag
   * - ``dec_done_retry``
     - 2
     - Codeword decoded a second time at ``MAX_L``, per codeword (``RETRY0``,
       ``RETRY1``). 0 with every status that also carries CRC flags 0.
   * - ``dec_done_cycles``
     - 32
     - Decode cycles
   * - ``dec_done_hits``, ``dec_done_early``
     - 4, 4
     - Search: ``HITS`` and ``EARLY`` of the record. 0 for decodes.
   * - ``dec_done_corr``, ``dec_done_margin``
     - 11, 11
     - Short-code decode: ``CORR`` and ``MARGIN`` of the record. 0 for
       every other job and for a short-code decode that did not reach its
       decision.

A short-code decode gives ``dec_done_crc``, ``dec_done_seg`` and
``dec_done_retry`` 0, and ``dec_done_cycles`` below 2^10
(``OGC_SHORT_CYC_W``). ``ogc_jobq`` keeps a short bit per job beside the
tag, and stores ``CORR``, ``MARGIN`` and the cycles of a short-code decode
packed in the 32 cycle bits of the result store (cycles in bits 9:0,
``CORR`` in 20:10, ``MARGIN`` in 31:21), so the store keeps its width. The
record of a short-code decode takes word 2 from bits 9:0 with every status,
and word 3 from the packed ``CORR`` and ``MARGIN`` only when its status is
``OK`` or ``WRITE_ERR``, and 0 otherwise.

``ADAPT`` is kept in the descriptor store beside ``LOG2L`` and ``SCALE`` and
is offered as ``dec_job_adapt`` with the other fields. A short-code decode
stores ``ADAPT`` as 0 and keeps ``QM`` in the RNTI field of the store, which
no other decode reads, and ``dec_job_short`` is A below 12 on a job that is
not a search. It plays no part in
validation. ``ogc_jobq_cpl`` keeps each engine result in a store of 16 words
of 44 bits (cycles, status and eight flag bits), written on the ``dec_done``
or ``enc_done`` handshake. The flag bits hold the two CRC flags, ``SEG`` and
the two retry bits of a decode, or ``HITS`` and ``EARLY`` of a search, OR-ed
together, because a decode gives 0 counts and a search 0 decode flags
(``ogc_jobq_search_chk`` asserts both). This keeps the store in one
``fakeregfile_32x46``. An encode result stores 0 in every flag. The tag store
keeps a search bit beside the tag, which selects what the record shows. The
record of a decode takes the CRC, ``SEG`` and retry flags from the store
only when its status is ``OK``, ``CRC_FAIL`` or ``WRITE_ERR``, and writes
them 0 otherwise. The record of a search writes them 0 and takes ``HITS``
and ``EARLY`` into word 3 with every status that its engine returned,
``ABORTED`` included. A job that the job queues complete themselves
(``INVALID``, ``FETCH_ERR``, aborted before dispatch) has word 3 0, as has
every record of another opcode. With ``ENABLE_ENC`` = 0 the result store has
41 bits (five flag bits, without ``HITS`` and ``EARLY``), the tag store has
no search bit, and every record has word 3 0.

``ogc_jobq_cpl`` has one record write open at a time. While a record's write
waits for its response, the next finished job is read out of the stores and
its record is staged, but its write command is offered only in the cycle
after that response. After a response with an error no command is offered
again, so a staged record is never written and ``CQ_PROD`` stays at the
failed record. The record beat follows its own command and is held until it
is taken.

The encoder has the same pair of interfaces with the prefixes ``enc_job_``
and ``enc_done_``: ``enc_job_id``, ``enc_job_bch`` (1 for broadcast),
``enc_job_a``, ``enc_job_e``, ``enc_job_rnti`` (16), ``enc_job_in_addr``,
``enc_job_out_addr``, and ``enc_done_id``, ``enc_done_status``. ``ogc_jobq``
holds ``dec_done_ready`` high outside reset, and holds ``enc_done_ready`` low
in a cycle where ``dec_done_valid`` is high, because both results are written
into one store.

To abort a running job, ``ogc_jobq`` asserts ``dec_abort_valid`` with
``dec_abort_id``, and ``enc_abort_valid`` with ``enc_abort_id``. The engine
completes that job as ``ABORTED`` if it holds it, and ignores the request
otherwise. Once ``ABORT_STATUS`` has reported a job as found, ``ogc_jobq``
writes its record as ``ABORTED`` with the CRC, ``SEG`` and retry flags 0,
whatever status the engine returns, because the engine may finish the job
before the request reaches it. ``ogc_jobq`` acts on an abort request only in
a cycle without a completion handshake, and it raises ``dec_abort_valid`` for
a decode it has flagged in the next cycle. A decode's record therefore
says ``ABORTED`` exactly when ``dec_abort_valid`` has named the job after it
was dispatched and no later than its completion handshake.

A job whose abort is found before an engine has taken it is never handed
over. ``ogc_jobq`` acts on an abort only in a cycle without a hand-over, and
from the cycle in which ``dec_abort_valid`` or ``enc_abort_valid`` names the
job it no longer offers it. An offer that is up then falls without a
transfer, and the job is dropped and completes ``ABORTED`` like a job
aborted in its queue. No other offer of ``dec_job_valid`` or
``enc_job_valid`` falls without a transfer. ``ogc_seq`` passes the offer of
a short-code job, and so its withdrawal, straight on to ``start_valid`` of
``ogc_rmd``. Every engine acts on a job only at its handshake.

``ogc_enc`` holds at most three jobs: one whose payload is fetched and whose
code is constructed, one that is encoded and written, and one whose write
waits for its answer or whose completion waits for ``enc_done_ready``. It
completes them in the order it accepted them, and it has one codeword write
outstanding at a time. The codeword write command is raised as rate
matching starts and held back only while the previous job's write waits for
its answer. An abort that reaches an encode job before its write command is
offered, including in the cycle that would raise it, completes the job
``ABORTED`` without any write. Once the command has been offered, the write
runs to its end and the job then completes ``ABORTED``. A payload read
error completes the job ``READ_ERR`` without a write, and a codeword write
answered with an error completes it ``WRITE_ERR``.

An encode job at N = 512 and E = 864 takes about 790 cycles of the encoder
when jobs come back to back and memory answers after 200 cycles (measured by
``make test-enc``). Most of it is the placement of the block bits, one leaf a
cycle.

Code construction
-----------------

``ogc_froz`` serves two requesters, port 0 for ``ogc_seq`` and port 1 for
``ogc_enc``, one request at a time, round robin.

A build without the encoder (``ENABLE_ENC`` = 0) has no use for the downlink
construction, so ``ogc_froz`` serves port 0 alone, without the arbiter, and
builds every request as a decode (n_max = 10) whatever ``cc_req_dec`` holds.
Port 1 is never ready and never completes there, and its inputs are not
read. ``make test-froz-uplink`` runs the cases of ``make test-froz`` through
port 0 of such a build, with the expected results of decodes.

In ``ogc_froz`` the two requester ports are packed buses, with port p at
``[p*W +: W]`` (``cc_req_valid[p]``, ``cc_req_k[11p +: 11]``, ``cc_req_e[14p +:
14]``). ``cc_done_valid`` has one bit per port. ``cc_done_log2n``,
``cc_done_rm_mode`` and ``cc_done_pc_pos`` are shared by both ports and hold
their values until the next completion. The requesters connect their own
unpacked ports of the table below to one slice each.

.. list-table:: One requester port of ogc_froz
   :header-rows: 1

   * - Signal
     - Dir (froz view)
     - Width
     - Meaning
   * - ``cc_req_valid``, ``cc_req_ready``
     - in, out
     - 1
     - Request handshake
   * - ``cc_req_target``
     - in
     - 2
     - Mask RAM to write: ``OGC_CC_SLOT0``, ``OGC_CC_SLOT1`` or ``OGC_CC_ENC``
   * - ``cc_req_dec``
     - in
     - 1
     - 1: decode (n_max = 10, parity-check rules). 0: encode (n_max = 9),
       only with ``ENABLE_ENC`` = 1
   * - ``cc_req_k``, ``cc_req_e``
     - in
     - 11, 14
     - K (information and CRC bits, without parity-check bits) and E
   * - ``cc_req_npc``
     - in
     - 2
     - n_PC, 0 or 3
   * - ``cc_done_valid``
     - out
     - 1
     - Pulse when the mask RAM is fully written
   * - ``cc_done_log2n``
     - out
     - 4
     - log2 N, 5 to 10
   * - ``cc_done_rm_mode``
     - out
     - 2
     - ``OGC_RM_REPEAT``, ``OGC_RM_PUNCTURE`` or ``OGC_RM_SHORTEN``
   * - ``cc_done_pc_pos``
     - out
     - 30
     - Parity-check leaf indices, three 10-bit fields, the unused ones 1023

The mask RAMs belong to their readers (two in ``ogc_seq``, one in
``ogc_enc``). ``ogc_froz`` writes them through ``mask_wr_en``,
``mask_wr_target`` (2), ``mask_wr_addr`` (5) and ``mask_wr_data`` (32). Bit b
of word w is leaf 32 w + b. It is 1 for an information or CRC bit and 0 for a
frozen or parity-check leaf. Only words below N / 32 (at least one) are
written. ``mask_wr_flags`` (2) comes with each word: bit 0 when every bit of
the word is 0, bit 1 when only bit 31 is 1. ``ogc_seq`` keeps the flags of
both slots in flops and gives the decoder those of the slot it decodes
(``mask_flags``).

The parity-check positions are given in ascending order, field 0 first.
``cc_done_valid`` comes one cycle after the last mask write.

A request is served by passes over the N polar indices in index order, 16 a
cycle. A ROM gives the reliability rank of each index (its place in the
reliability sequence), and each pass compares the ranks of the eligible
indices (those not frozen by puncturing or shortening) with a candidate rank.
The rank of the least reliable member of a set of S indices is found by a
search of five passes, each of which settles one base-4 digit of the rank.
Each pass counts
the eligible indices at or above the three candidates that the next digit can
give, and keeps the largest digit whose count still reaches S. The last pass
writes the mask. With parity-check bits the unit also searches for the next
one or two least reliable members, or for the K-th with n_wm = 1, and reads
the position of each parity-check leaf in a pass of its own. For n_wm = 1, one
pass collects the Hamming weights of the candidates and a search over the
ranks of the lightest weight picks the most reliable of them.

A request therefore takes P (N / 16 + 1) + 7 cycles from its handshake to
``cc_done_valid``, with P = 6 passes without parity-check bits, 19 with n_PC
= 3 and n_wm = 0, and 25 with n_wm = 1. The table gives the longest request
measured by ``make test-froz`` for each N. Uplink control information uses
parity-check bits only for K of 25 or less, where N is at most 256, so the
two right-hand columns above N = 256 are reached only by direct requests to
the unit.

.. list-table:: Cycles from the request handshake to cc_done_valid
   :header-rows: 1

   * - N
     - Without parity-check bits
     - n_PC = 3, n_wm = 0
     - n_PC = 3, n_wm = 1
   * - 32
     - 25
     - 64
     - no case
   * - 64
     - 37
     - 102
     - no case
   * - 128
     - 61
     - 178
     - 232
   * - 256
     - 109
     - 330
     - 432
   * - 512
     - 205
     - 634
     - 832
   * - 1,024
     - 397
     - 1,242
     - 1,632

The construction of the next decode runs while the current one decodes, so
its time falls outside the decode latency. The encoder asks for its next
construction once the mask of its previous job has been read, and
``make test-enc`` measured 884 cycles a job for back-to-back encodes at N =
512, E = 864. ``make test-top-load`` finishes its slot with encodes queued
ahead of decodes on one ring at cycle 145,669 of 160,000.

Rate recovery
-------------

.. list-table:: ogc_seq to ogc_rrec
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rr_start_valid``, ``rr_start_ready``
     - 1
     - Start handshake
   * - ``rr_slot``
     - 1
     - Channel-buffer slot to fill
   * - ``rr_addr``, ``rr_e``
     - AW, 14
     - LLR buffer address and E of this codeword
   * - ``rr_log2n``, ``rr_rm_mode``
     - 4, 2
     - From code construction
   * - ``rr_ibil``, ``rr_scale``
     - 1, 3
     - Descriptor fields
   * - ``rr_comb_op``, ``rr_comb_ctx``, ``rr_cw``
     - 2, 5, 1
     - Combining operation, context and codeword index
   * - ``rr_done_valid``, ``rr_done_err``
     - 1, 1
     - Pulse when the slot is full, or when the job stopped on a read error
   * - ``rr_abort``
     - 1
     - Pulse: stop, drain outstanding reads, then report done

``ogc_rrec`` writes whole rows of the channel buffer with ``chan_wr_en``,
``chan_wr_slot``, ``chan_wr_row`` (5) and ``chan_wr_data`` (192). Row r holds
the LLRs of positions 16 r to 16 r + 15 in bits 95:0 (position 16 r + i at
bits ``6i +: 6``) and of positions N/2 + 16 r to N/2 + 16 r + 15 in bits
191:96. For N = 32, row 0 holds all positions. N / 32 rows are written.

Between the 8-bit sums and the 6-bit saturation, a row passes through the
combining store as 32 sums of 8 bits, in the same position order as the row
and with the lower half in bits 127:0. ``ogc_rrec`` sends the row on
``comb_in_valid``, ``comb_in_ready`` and ``comb_in_data`` (256), and the store
returns it on ``comb_out_valid``, ``comb_out_ready`` and ``comb_out_data``
(256). Without combining the row goes straight through inside ``ogc_rrec``.

After ``rr_abort``, ``rr_done_err`` is set only when the drained read command
had an error. An abort during the gather may withdraw ``comb_in_valid``
before ``comb_in_ready``, and rows already written stay in the slot.

Combining store
---------------

``ogc_comb`` takes each codeword of a combining job from ``ogc_seq`` after
code construction and before rate recovery starts. It checks the context for
the first codeword, reads the stored sums of an accumulate into its prefetch
RAM while rate recovery stages the LLRs, adds them to the rows that pass
through ``comb_in_*`` and ``comb_out_*``, keeps the new sums in the same RAM
and spills them as one write command once the last row has passed. The
codeword is done when the spill has its answer, and only then does
``ogc_seq`` mark the slot full. A job's context is released by
``comb_end_*`` when ``ogc_seq`` hands the job's completion to the job queues.

.. list-table:: ogc_seq to ogc_comb
   :header-rows: 1

   * - Signal
     - Dir (comb view)
     - Width
     - Meaning
   * - ``comb_start_valid``, ``comb_start_ready``
     - in, out
     - 1
     - Codeword start handshake
   * - ``comb_start_ctx``, ``comb_start_op``, ``comb_start_cw``
     - in
     - 5, 2, 1
     - Context, ``COMB_OP`` and codeword index
   * - ``comb_start_log2n``, ``comb_start_e``, ``comb_start_seg``, ``comb_start_scale``
     - in
     - 4, 14, 1, 3
     - log2 N of the codeword, the descriptor's E (not E_r), segmented flag
       and ``SCALE``, checked and recorded for codeword 0
   * - ``comb_check_valid``, ``comb_check_err``
     - out
     - 1, 1
     - Pulse once per start. With the error set (an accumulate on an invalid
       or mismatched context) nothing else follows and the context is
       untouched. Codeword 1 is never checked.
   * - ``comb_done_valid``, ``comb_done_rd_err``, ``comb_done_wr_err``
     - out
     - 1, 1, 1
     - Pulse after a checked codeword when every row has passed and the
       spill write is answered, or when it stopped. The flags give a
       prefetch read error or a spill write error.
   * - ``comb_abort``
     - in
     - 1
     - Pulse: stop taking rows, drain the prefetch read and report done. A
       spill whose write command is issued runs to its end. No spill starts
       after the pulse.
   * - ``comb_end_valid``, ``comb_end_ctx``, ``comb_end_code``
     - in
     - 1, 5, 2
     - Pulse once for every dispatched combining job, in the cycle that its
       completion is handed to the job queues. ``OGC_COMB_END_RELEASE``
       clears busy only (``COMB_ERR``, or a job stopped before its check),
       ``OGC_COMB_END_FREE`` also clears valid (CRC pass, or an error or an
       abort found after the check), ``OGC_COMB_END_KEEP`` sets valid and
       the context's tick (CRC fail of a job that no abort found).

``ogc_seq`` sends ``rr_abort`` and ``comb_abort`` together when a codeword
stops, and waits for both ``rr_done_valid`` and ``comb_done_valid`` before it
reports. A prefetch read error in ``ogc_comb`` makes ``ogc_seq`` stop rate
recovery the same way. A spill write error does not stop the codeword. The
slot is marked with it, and the job completes ``WRITE_ERR`` after its
decode.

Inside, ``ogc_comb_table`` holds the valid and busy bits of the 32 contexts
in flops, and their fields (log2 N, E, segmented flag, ``SCALE``,
transmission count, tick) in a 16-word single-port RAM, two contexts a word.
A register read has the RAM port in its own cycle. Checks, kept contexts and
the timeout sweep use the port in the other cycles, one step at a time, and
the sweep reads two contexts a cycle. A check that passes writes the job's
fields and sets valid in the same cycle, so a register read shows them while
the context is busy. The job's end then keeps or frees the context.
``ogc_comb_engine`` holds the 64 × 128-bit prefetch RAM (beat 2r holds the
lower half of row r, beat 2r + 1 the upper half) and adds one half row a
cycle.

Decoder
-------

.. list-table:: ogc_seq to ogc_dec
   :header-rows: 1

   * - Signal
     - Dir (dec view)
     - Width
     - Meaning
   * - ``dec_start``
     - in
     - 1
     - Pulse: decode the current slot
   * - ``dec_log2n``, ``dec_log2l``
     - in
     - 4, 2
     - Code length and run-time list size
   * - ``dec_k``, ``dec_crc11``
     - in
     - 11, 1
     - K, and 1 for CRC11 or 0 for CRC6
   * - ``dec_npc``, ``dec_pc_pos``
     - in
     - 2, 30
     - Parity-check count and leaf indices
   * - ``dec_leaf``
     - in
     - 1
     - ``LEAF`` of the job: no simplified nodes
   * - ``mask_flags``
     - in
     - 64
     - Flags of the slot being decoded: bit 2w, every leaf of mask word w
       frozen; bit 2w + 1, only leaf 31 of word w information. Stable from
       ``dec_start`` to the verdict. The slot is freed at the verdict and
       can take its next job during traceback, so the flags can change
       after it
   * - ``dec_abort``
     - in
     - 1
     - Pulse: stop and return to idle without a verdict
   * - ``chan_rd_en``, ``chan_rd_row``, ``chan_rd_data``
     - out, out, in
     - 1, 5, 192
     - Channel-buffer read of the slot being decoded
   * - ``mask_rd_en``, ``mask_rd_addr``, ``mask_rd_data``
     - out, out, in
     - 1, 5, 32
     - Mask RAM read of the slot being decoded
   * - ``dec_busy``
     - out
     - 1
     - High from start until traceback ends
   * - ``verdict_valid``, ``verdict_pass``
     - out
     - 1, 1
     - Pulse with the CRC verdict
   * - ``tb_valid``, ``tb_index``, ``tb_bit``
     - out
     - 1, 10, 1
     - One decoded bit a cycle, information-bit index K - 1 down to 0
   * - ``tb_done``
     - out
     - 1
     - Pulse after the bit of index 0
   * - ``dec_dl``, ``dec_full``
     - in
     - 1, 1
     - With ``dec_start``: a search entry (downlink mode), and its ``FULL``
   * - ``dec_syn0``
     - in
     - 24
     - With ``dec_start`` in downlink mode: the syndrome start value s0(A), bit j in bit j
   * - ``dec_rnti``, ``dec_rmask``
     - in
     - 64, 4
     - With ``dec_start`` in downlink mode: RNTI r in bits 16 r + 15 to 16 r,
       and the start mask (bits 0 to NRNTI - 1 set)
   * - ``verdict_rnti``, ``verdict_metric``, ``verdict_early``
     - out
     - 2, 12, 1
     - With ``verdict_valid`` in downlink mode: RNTI index and metric of a
       hit (``verdict_pass`` high), and a miss that stopped early

``CYCLES`` counts the cycles from ``dec_start`` to ``verdict_valid``.

In downlink mode the decoder latches ``dec_syn0``, ``dec_rnti``,
``dec_rmask`` and ``dec_full`` at ``dec_start`` and ignores ``dec_crc11``,
``dec_npc`` and ``dec_pc_pos`` (``ogc_seq`` gives 0). ``verdict_pass`` marks
a hit. A hit is traced back, and its ``tb_index`` is the payload position
v - (164 - K) of each information bit, which is A or more for a CRC bit, so
``ogc_rrec_join`` drops the CRC bits by its existing rule (index >= A). The
beats come in reverse information-leaf order, so their indices are not
monotonic. A miss, early or at the last leaf, gives ``verdict_valid`` with
``verdict_pass`` low and no traceback: neither ``tb_valid`` nor ``tb_done``
follows, and ``dec_busy`` falls in the cycle after the verdict. Outside
downlink mode the new outputs are 0.

Downlink mode exists only with ``ENABLE_SRCH`` = 1. With ``ENABLE_SRCH`` = 0
the decoder reads neither ``dec_dl`` nor the other search inputs, always
decodes in uplink mode and drives ``verdict_rnti``, ``verdict_metric`` and
``verdict_early`` to 0. The search logic named below is then not built.

Inside ``ogc_dec``, ``ogc_prune`` has these ports. A slot index has ``PW``
bits, log2 of ``MAX_L`` (3 at ``MAX_L`` = 8 and 2 at ``MAX_L`` = 4):

.. list-table:: ogc_prune
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``init``, ``log2l``
     - in
     - 1, 2
     - Pulse at the start of a codeword: slot 0 live with metric 0, M = 0
   * - ``leaf_valid``, ``leaf_kind``
     - in
     - 1, 2
     - One leaf (``OGC_LEAF_FROZEN``, ``_INFO``, ``_PC``)
   * - ``leaf_llr``
     - in
     - 8 MAX_L
     - Leaf LLR of slot s at ``[8s +: 8]``
   * - ``leaf_pcbit``
     - in
     - MAX_L
     - Bit y0 of each slot, for a parity-check leaf
   * - ``pm``, ``live``
     - out
     - 12 MAX_L, MAX_L
     - Registered metrics and live mask
   * - ``info_done``
     - out
     - 1
     - High in cycle c + 3 for an information leaf given in cycle c
   * - ``info_parent``, ``info_bit``, ``info_live``
     - out
     - PW MAX_L, MAX_L, MAX_L
     - With ``info_done``: parent slot, bit and liveness of each slot after the leaf

A frozen or parity-check leaf updates ``pm`` at the end of its own cycle, so
such leaves may come every cycle. After an information leaf in cycle c no leaf
may be given in cycles c + 1 to c + 3. ``pm`` and ``live`` take the new values
at the end of cycle c + 3. ``log2l`` is sampled with ``init`` and holds for the
codeword. ``init`` also cancels an information leaf still in flight. A dead
slot reads ``pm`` 0. Inside ``ogc_prune`` a dead slot holds the largest
metric, so that the tree that finds the smallest live metric for the
normalization reads the metric registers without gating. ``pm`` masks dead
slots to 0.

``ogc_dec_sched`` issues one operation a cycle with ``iss_valid``, level and
chunk, and the same operation reaches execute one cycle later. A g at level 5
or above is preceded by the combine of the partial sums that it reads (see the
decoder specification, section "Storage"). Chunk 0 of the combine issues one
cycle before the g, and chunk c + 1 issues with chunk c of the g. ``ogc_psum``
gives the g in execute its bits on ``psum_g``.

.. list-table:: ogc_dec_sched to ogc_psum
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``cmb_valid``, ``cmb_chunk``
     - in
     - 1, 5
     - Issue of one combine chunk at level ``iss_level``
   * - ``psum_g``
     - out
     - 16 MAX_L
     - Partial sums of slot s at ``[16s +: 16]`` for the g in execute

Simplified nodes (decoder specification, section "Simplified nodes") add
these signals. ``ogc_dec_sched`` classifies each operation's node at issue.
Every chunk of the operation of a simplified node reaches execute with
``ex_node`` high, and ``ex_node_first`` marks its chunk 0. ``ogc_llr`` gives
the operation's outputs on ``ex_fg`` (slot s, lane i at ``[8(16s + i) +:
8]``; lanes at and above 2^t are not part of a node at level t < 4).
``ogc_dec_node`` registers them in the next cycle and adds the lower eight
lanes of the register into P0 or P1 in each cycle after it, with one adder
tree per slot. A chunk of up to eight LLRs adds into P0 in the first cycle
and into P1 in the third. A chunk of 16 adds its two halves into P0 in the
first two cycles and into P1 in the next two. The register swaps its halves
after every cycle of the chunk but the last. ``ogc_dec_sched`` issues the
next chunk of a node so that it reaches execute in the last cycle of the
sums, two or three cycles after the chunk before it. For a rate-0 or
repetition node whose last chunk is in execute in cycle x, the sums are
complete at the end of cycle x + 3 (x + 4 for chunks of 16), and
``nd_valid`` is high in cycle x + 4 (x + 5).

.. list-table:: Node signals inside ogc_dec
   :header-rows: 1

   * - Signal
     - From, to
     - Width
     - Meaning
   * - ``ex_node``, ``ex_node_first``
     - sched to node
     - 1, 1
     - The operation in execute computes a simplified node; its chunk 0
   * - ``ex_fg``
     - llr to node
     - 128 MAX_L
     - Outputs of the operation in execute
   * - ``nd_p0``, ``nd_p1``
     - node to prune
     - 16 MAX_L each
     - P0 and P1 of slot s at ``[16s +: 16]``, valid with ``nd_valid`` of a
       rate-0 or repetition node and held until the next node's sums
   * - ``nd_valid``, ``nd_kind``
     - sched to prune, psum and split
     - 1, 2
     - One node: rate-0 (0), repetition (1), rate-1 (2) or SPC (3)
   * - ``nd_load``
     - sched to split
     - 1
     - The node's LLRs are in the register of ``ogc_dec_node`` (cycle c - 1,
       rate-1 and SPC nodes)
   * - ``nd_level``, ``nd_index``
     - sched to psum
     - 4, 10
     - The node's level t and its last leaf i0 + 2^t - 1

With ``nd_valid`` in cycle c, ``ogc_prune`` treats a rate-0 node like a
frozen leaf (metrics at the end of cycle c, penalty P0) and a repetition node
like an information leaf (``info_done`` in cycle c + 3, keys of the
specification). ``ogc_psum`` commits a rate-0 node at the end of cycle c and a
repetition node with ``info_done``: CRC, parity-check register rotated 2^t
times, flop partial sums and the zero flags of the stored levels below t.
No leaf and no other node reaches ``ogc_prune`` or ``ogc_psum`` in cycles c + 1
to c + 3 after a repetition node, and the next operation issues no earlier
than cycle c (rate-0) or c + 3 (repetition), so that its execute stage sees
the committed state.

``ogc_dec_sched`` classifies a node of 16 leaves or fewer from the mask word of
the head and a larger one from ``mask_flags``, and fetches the mask word
whenever the head enters a new 32-leaf word. A jump into a new word lands on a
g at level 5 or above, so the word is loaded before any smaller node is
classified. A code of 32 leaves waits two cycles after ``dec_start`` for its
first mask word, because its first operation (level 4) is classified from it.
When a node holds the last leaf, ``tree_done`` follows its commit (cycle c + 1
for rate-0, c + 4 for repetition). ``ogc_dec_node`` loads the LLR register in
every cycle in which it does not swap the halves, and carries the node in
per-lane flags, which also drop the lanes at and above 2^t.

Rate-1 and SPC nodes (levels 1 to 4) are decided by ``ogc_dec_split``. It
holds the node registers of every slot (codeword beta, 16 bits, zero above
2^t, entry slot e, ``PW`` bits, and the toggle tau) and, for every entry slot,
the positions already ranked, the first position j_0 with its magnitude and
the next position with its magnitude, which is also the position that a split
flips. ``ogc_dec_node`` keeps the node LLRs while ``llr_hold`` is high, from
``nd_load`` to the commit, by swapping the halves of its register every cycle,
so its lower half holds lanes 0 to 7 in the cycle of ``nd_load`` and every
second cycle after it. A search finds the least reliable unranked lane of each
entry slot in two cycles, lanes 0 to 7 in the first and lanes 8 to 15 in the
second, the lower lane on equal magnitude. Searches start with ``nd_load``
(j_0), in cycle c + 1 for an SPC node (j_1) and two cycles after every split,
so that the next position replaces the split's own in the cycle of the split's
``info_done``, after the flip has read it.

With ``nd_load`` in cycle c - 1, every slot takes e = s, beta the hard
decisions and tau the parity of an SPC node. In cycle c (``nd_valid``) an SPC
node flips beta at j_0 where tau is 1. Split k is given to ``ogc_prune`` as a
repetition step in cycle c + 1 + 4k for a rate-1 node and c + 3 + 4k for an
SPC node, which waits for its second position, with P0 the keep penalty and
P1 the flip penalty, both from the registers of that cycle. Its
``info_done`` comes three cycles later, and the clone copies the node
registers of the parent and flips the flip survivors. A node without splits
(L = 1) takes its one metric step as a rate-0 step in cycle c + 1. The commit
(``nc_valid``) follows the last ``info_done`` by one cycle, or comes in cycle
c + 1 without splits. The next operation can issue in the commit cycle.

.. list-table:: Rate-1 and SPC signals inside ogc_dec
   :header-rows: 1

   * - Signal
     - From, to
     - Width
     - Meaning
   * - ``llr_hold``, ``node_llr``
     - split to node, node to split
     - 1, 128 MAX_L
     - Keep the node LLRs by swapping the halves every cycle; the LLR register,
       slot s at ``[128s +: 128]``, lanes 0 to 7 in the lower half after the
       load
   * - ``sp_valid``, ``sp_zero``
     - split to prune and psum
     - 1, 1
     - One split, or the single step of a node without splits
   * - ``sp_keep``, ``sp_flip``
     - split to prune
     - 7 MAX_L, 8 MAX_L
     - Keep and flip penalties of slot s at ``[7s +: 7]`` and ``[8s +: 8]``, valid with
       ``sp_valid`` or ``sp_zero``. A keep penalty is one LLR magnitude and a flip
       penalty at most two, and ``ogc_dec`` widens both to 16 bits for ``ogc_prune``.
   * - ``node_busy``, ``node_active``
     - split to sched
     - 1, 1
     - The node decides and no operation may issue; the node has not committed
   * - ``nc_valid``, ``nc_spc``
     - split to psum
     - 1, 1
     - Commit of a rate-1 (``nc_spc`` 0) or SPC node, level and last leaf on ``nd_level`` and ``nd_index``
   * - ``nc_code``, ``nc_entry``
     - split to psum
     - 16 MAX_L, PW MAX_L
     - Beta and e of slot s, held after the commit until the next rate-1 or SPC node
   * - ``rows_busy``, ``rows_many``, ``rows_pending``
     - psum to sched
     - 1, 1, 1
     - More than 8 survivor rows of the node still to write, counting from the
       commit cycle; more than 12; any buffered row

At a split's ``info_done``, ``ogc_psum``, ``ogc_psum_store`` and ``ogc_llr``
copy the parent state as at an information leaf, but ``ogc_psum`` folds no
bit, shifts no CRC and writes no survivor row. At the commit, for every slot,
``ogc_psum`` forms u = beta G, steps the parity-check register once per leaf
and folds beta into the flop partial sums as the node's codeword, repeated
over 16 bits. It shifts the u bits of the information leaves into the CRC in
leaf order, two in the commit cycle and two with every pair of buffered rows
after it (``ogc_psum_trace`` gives them on ``drain_valid``, ``drain_two`` and
``drain_bits``), so the CRC is complete when the last row is written. The levels
below t are cleared as for the other nodes. The
combine reads the same repeated codeword in place of the bit of the last
leaf while the last step was a rate-1 or SPC commit.

The survivor memory keeps even rows in one single-port bank and odd rows in
the other, and the traceback reads them alternately. The survivor rows of the
node are written two a cycle. The first, (e, u) of every slot, and the second,
(s, u), are written in the commit cycle and the others, (s, u), from a buffer
in the cycles after it. ``ogc_dec_sched`` holds an information leaf, and a
rate-1 or SPC node at L = 1, while ``rows_busy`` is high, and a repetition
node or a rate-1 or SPC node at a larger L while ``rows_many`` is high. The
first row or CRC step of the held step then comes after the last buffered
row, four cycles after its issue for an information leaf and at least six
for the others. It raises ``tree_done`` only once the node has committed and
every row is written.

In downlink mode the decoder runs the same walk with the rules of the decoder
specification, section "Downlink search". Everything in this part of the
section exists only with ``ENABLE_SRCH`` = 1. ``ogc_dec`` passes the parameter
to ``ogc_dec_sched``, ``ogc_psum`` and ``ogc_psum_trace``, and with
``ENABLE_SRCH`` = 0 these build no pattern walk, no syndrome step, no walk
hold, no early stop and no downlink verdict rule. The path state is then the
CRC register alone, the survivor rows carry no pattern value, and the signals
in the table below are constants. ``ogc_dl_walk`` reads the input
interleaver pattern (``rtl/froz/ogc_ilv_table.vh``) two entries a cycle from
``dec_start`` on, keeps the values v >= 164 - K in a 16-entry FIFO, and looks
up the two values at its head in a constant table of CRC columns
(``rtl/dec/ogc_dl_crc_table.vh``, written by ``rtl/dec/gen_dl_crc.py`` from
py3gpp's CRC24C and checked against a polynomial division). An entry of the
table holds col(v) for v < 140, or a CRC flag and j = v - 140. Every survivor
row takes one value off the FIFO, so a leaf takes one and a commit or a
buffered pair two. The values below 164 - K leave gaps in the walk that a
node commit could otherwise outrun, so ``ogc_dec_sched`` holds a step that
writes survivor rows until every row before it is written and the FIFO holds
a value for each of its rows (one for a leaf or repetition node, 2^t for a
rate-1 node and 2^t - 1 for an SPC node), or until the pattern is read to its
end. ``ogc_psum`` gives the count on ``walk_avail``. With one place left and
two values to keep, the walk takes the first and reads the pair again, so the
FIFO fills to all 16 places.

The CRC register of every slot widens to 28 bits, S in bits 0 to 23 and R in
bits 24 to 27, and is copied on clone through the same parent select. S and R
are loaded from ``dec_syn0`` and ``dec_rmask`` in the ``dec_start`` cycle. At
an information leaf or repetition node, ``ogc_dl_syn`` steps the parent's S
and R by the slot's bit. The syndrome bit S[j] that a CRC bit meets is read
from every slot before the parent select and steered with it, which keeps the
select off the longest path. A commit and every buffered pair step S and R by
two bits of the slot's own state, in leaf order, like the uplink CRC. The
survivor rows carry the pattern value of their bit (8 bits a row), and the
traceback gives ``tb_index`` = v + K - 164.

The next slot assignment after a commit waits until the drain has ended.
The row hold above does this in both modes: a step that writes rows issues
only when the rows left take no more cycles than the step needs to reach its
own slot assignment, so no clone copies S or R while bits of the node still
drain in. Until the pattern is read to its end, the walk hold makes the step
wait for the last row itself. Both holds delay the issue, so their cycles are
part of ``CYCLES``. ``ogc_dl_chk`` asserts that no slot assignment meets a
drain.

``ogc_psum_trace`` marks the end of every step with its last row (a leaf or
repetition node at once, a commit with its last buffered pair) and whether
any of its values was a CRC bit. In the next cycle, without ``FULL``, when no
live slot has R nonzero and fewer than K rows are written, it gives
``verdict_valid`` with ``verdict_early`` and no traceback, and the pulse
stops the walk as an abort does. A step that writes the last row is left to
the scan, which gives the same miss. The scan takes R nonzero in place of a
passing CRC, and gives the chosen slot's lowest R bit and metric on
``verdict_rnti`` and ``verdict_metric``. A miss ends at the verdict, and
``dec_busy`` falls in the next cycle.

.. list-table:: Downlink signals inside ogc_dec
   :header-rows: 1

   * - Signal
     - From, to
     - Width
     - Meaning
   * - ``walk_avail``
     - psum to sched
     - 5
     - Values left in the walk FIFO after the rows of the cycle, 0 while rows
       of a commit remain, 31 once the pattern is read to its end
   * - ``walk_pop``
     - trace to walk
     - 2
     - Survivor rows written in the cycle, one value each
   * - ``walk_head0``, ``walk_head1``
     - walk to trace
     - 8, 8
     - Pattern values of the first and second row of the cycle
   * - ``walk_entry0``, ``walk_entry1``
     - walk to psum
     - 25, 25
     - Table entries of the two values: column, or CRC flag (bit 24) and j
   * - ``dl_stop``
     - psum to sched, prune, split
     - 1
     - The early verdict, which stops the walk and cancels a step in flight

The LLR and partial-sum pointer tables are both instances of ``ogc_dec_ptr``,
with 9 and 4 levels respectively. A clone and a write never come in the same
cycle.

.. list-table:: ogc_dec_ptr
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``init``
     - in
     - 1
     - Pulse at the start of a codeword: every path points at its own slots
   * - ``clone``, ``clone_parent``, ``clone_live``
     - in
     - 1, PW MAX_L, MAX_L
     - Each live slot copies the pointer row of its parent slot
   * - ``write``
     - in
     - LEVELS
     - One-hot: every path now owns its slot of that level
   * - ``ptr_next``, ``ptr_reg``
     - out
     - PW MAX_L LEVELS each
     - Table as it will be and as it is, path p level t at ``[PW(p LEVELS + t) +: PW]``

Sequencer
---------

``ogc_seq`` keeps the two channel-buffer slots with their records (job
entry, A, K, n_PC, code length, parity-check positions, L, ``ADAPT``,
``LEAF``, output address, segmented flag, codeword index, context, and, with
the search built, the search flag, entry index and last-entry flag), the
channel buffer, and the mask RAM and mask-word flags of both slots. Two
parts work on the slots. The front end ``ogc_seq_front`` takes a job into a
free slot and runs code construction, the context check and rate recovery
for one codeword at a time. The back end ``ogc_seq_back`` decodes the oldest full slot, traces it
back into ``ogc_rrec_join``, writes the payload and pushes every completion.
The ports of ``ogc_seq`` are those of the tables above.

.. list-table:: Slot states
   :header-rows: 1

   * - State
     - Meaning
   * - ``SL_FREE``
     - No codeword. The front end can take a job or a second codeword.
   * - ``SL_FILL``
     - The front end builds the codeword (code construction, context check, rate recovery).
   * - ``SL_FULL``
     - The channel buffer is full and the codeword waits for the decoder.
   * - ``SL_DEC``
     - The decoder runs on the slot, in one pass or, for an adaptive
       codeword, in two. The slot is freed at the final verdict.
   * - ``SL_SKIP``
     - A second codeword or a later search entry that failed in the front
       end, or a full codeword or entry that was aborted. The back end
       reports it in order without decoding.

A slot that turns full or skipped while the other slot is already full or
skipped is marked younger, and the back end takes the older one first. A
segmented job holds one slot per codeword. Its second codeword claims the
next free slot once the first is full, before the front end takes another
job, and reads its LLRs from E_r on. The second codeword is therefore
claimed at the latest in the cycle its first codeword starts to decode, and
it never decodes before the first.

A few fields of the record are narrowed or shared:

- The decoder's CRC length is not kept, because it follows from n_PC
  (CRC11 when n_PC is 0).
- A parity-check position is kept in 8 bits. Parity-check bits come only
  with K of 25 or less, where N is at most 256 (TS 38.212 section 5.3.1).
  The upper bits of ``dec_pc_pos`` read 0.
- A skipped slot never decodes, so its code length field holds its end
  status.
- The claim copies the record from the slot that is not free. This is the
  first codeword's slot, which is still claimed then.
- The mask-word flags are kept in flops beside the mask RAM, 64 bits a
  slot, and written with each mask word for a slot. They have no reset and
  are never cleared, because a pass reads only the N / 32 words that code
  construction wrote for its codeword.

The slot in the front end stays claimed until its codeword leaves the front
end, so the front end keeps no copy of its record. ``ogc_seq`` drives the
requests of code construction, rate recovery and the combining store, and
the report of a failed job, with the job entry, K, n_PC, code length and
context straight from that record, and gives the front end the abort match.
These fields do not pass through ``ogc_seq_front``, because synthesis keeps
the parts apart and a field passed through a part costs a buffer for each
bit. The back end reads the
picked slot only in ``BE_IDLE`` and the slot in decode only outside it, so
one read through ``read_slot`` serves both.

.. list-table:: Signals between the parts
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``accept``, ``claim``, ``fe_slot``
     - front
     - A job taken, a second codeword claimed, and the slot that the front end works on
   * - ``fe_cc_done``, ``fe_filled``, ``fe_skip``, ``fe_end_status``, ``fe_spill_err``
     - front
     - Code construction answered, slot full, second codeword failed with its status, spill write error
   * - ``fe_end``
     - front
     - The codeword in the front end failed, first or second
   * - ``report_valid``, ``report_take``
     - front, back
     - A first codeword that failed ends its job, and the back end takes the completion
   * - ``pick_slot``, ``start``, ``skip_go``
     - back
     - Oldest ready slot, decode start on it, skip of it
   * - ``restart``
     - back
     - Second pass started on the slot in decode, at ``MAX_L``
   * - ``be_slot``, ``read_slot``, ``verdict_taken``, ``be_release``
     - back
     - Slot in decode, slot that the decoder and the back end read (the picked slot in ``BE_IDLE``), verdict taken, slot freed after an abort
   * - ``srch_rd_en``, ``ent_load``
     - front
     - Read of a search entry, and the entry on ``srch_rd_data``
   * - ``fe_search``, ``ent_last``, ``syn_pending``
     - slot table
     - The front end works on a search, on its last entry, and s0(A) steps are still to run
   * - ``srch_waiting``
     - slot table
     - A search entry is full and waits for the decoder, so no new search is taken

The signals of the search exist only with the search built. Without it they
are constant 0, and each part ignores those it takes from another.

The back end steps through these states:

.. list-table:: Back-end states
   :header-rows: 1

   * - State
     - Meaning
   * - ``BE_IDLE``
     - No codeword in the decoder. The back end picks the oldest ready slot
       and starts or skips it.
   * - ``BE_DEC``
     - The decoder runs a pass on the slot in ``be_slot``.
   * - ``BE_TB``
     - The verdict was taken and traceback feeds ``ogc_rrec_join``.
   * - ``BE_STOP``
     - A failing first pass is being stopped before the second pass starts.
   * - ``BE_ABORT``
     - An aborted codeword is being stopped. The slot is freed once the
       decoder is idle.

The back end pushes at most one completion a cycle into a four-entry queue,
in this order: a result write that was answered, a payload dropped after an
abort, the end of a search, a job ended in the front end, a decode stopped
by an abort, and a skipped slot. A decode starts only when the queue and the pending result
writes leave a place for its own completion. A pending result write keeps
its spill error flag instead of its status, and the status is formed again
from that flag, the CRC flags and the segmented flag when the write is
answered.

Each completion carries its context end through the queue, and
``comb_end_*`` gives it in the cycle that the completion is handed to the
job queues. The end code is formed from the status at the push, but an
abort can still find the job after that, or while its payload write runs,
and the job queues then record it ``ABORTED``. The back end therefore keeps
an aborted flag for each of the 16 job entries, cleared when ``ogc_seq``
takes the job and set by ``dec_abort_valid``. At the hand-over a
``OGC_COMB_END_KEEP`` becomes ``OGC_COMB_END_FREE`` when the flag of the
job's entry is set or when ``dec_abort_valid`` names the job in that cycle.
With the abort timing of ``ogc_jobq`` (section Parts and stores), the
context is then freed exactly when the record says ``ABORTED``.
``ogc_comb_end_chk`` asserts this against the job table.

A segmented job decodes its first codeword, and ``ogc_rrec_join`` holds that
payload while the second one decodes. The join then packs both payloads
into one, without the filler bit, and writes it. When the second codeword
fails or is aborted, the back end cancels the held payload. A cancel acts
only on a held payload, so a job whose first codeword never decoded leaves
the join alone.

Adaptive retry
~~~~~~~~~~~~~~

A decode start arms a retry when the slot has ``ADAPT`` set and its L is
below ``MAX_L``. When the verdict of an armed pass fails, the back end does
not take it. The slot stays ``SL_DEC``, the join is not loaded,
``dec_cycles_valid`` stays low and the completion entries are not touched.
Instead the back end moves to ``BE_STOP`` and sends ``dec_abort`` in the next
cycle, which clears the decoder's busy flag and its traceback in the cycle
after. No traceback beat has left the decoder by then. Once ``dec_busy`` is
low the back end starts the decoder again on ``be_slot`` with ``dec_log2l``
set to log2(``MAX_L``), raises ``restart`` (which is ``retry_event``) and
returns to ``BE_DEC`` with the retry disarmed. The second pass therefore
starts two cycles after the failing verdict. It does not go through the pick
of the oldest ready slot, because the other slot may be full and older. The
front end writes only into the slot that it fills, so the channel buffer and
the mask of the slot still hold the codeword and no input read, code construction or rate
recovery is repeated. Meanwhile the front end goes on with the other slot.

The retry decision adds no long path. The armed flag is set at the start,
and a failing verdict is one gate away from the decoder's registered
``verdict_valid`` and ``verdict_pass``.

The cycle counter runs only in ``BE_DEC`` and is cleared only at a start
from ``BE_IDLE``, so the count at the final verdict is the sum of both passes,
each from its start to its verdict. ``LAST_DEC_CYCLES`` and the codeword's
share of ``CYCLES`` are set once, at the final verdict.

The second pass gives the codeword's verdict, traceback and payload. Its
retry flag is kept per codeword next to the CRC flags and travels with the
pending result write into the completion (``dec_done_retry`` bit 0 for the
first codeword, bit 1 for the second). Completions pushed for a job that was
aborted, skipped or ended in the front end carry retry flags 0, and a result
write answered with an error keeps them. Each codeword of a segmented job
arms its own retry at its own start.

The combining context is released with the completion, so it stays busy
through the second pass and the final status frees or keeps it. The place in
the done queue that the first start reserved also holds, since the back end
starts nothing else before the codeword completes.

Traceback reaches the join only in ``BE_TB``, so a beat from a stopped pass
cannot land in a held first-codeword payload.

Result write
~~~~~~~~~~~~

``ogc_rrec_join`` raises ``wr_cmd_valid`` only when the whole payload is in
its buffer, and then sends ceil(len / 16) beats with ``wr_data_last`` on the
last. It has one command open at a time and never cancels one. The job
completes when ``wr_done_valid`` answers the command. ``ogc_seq_chk``
asserts the beats owed on the command.

Search jobs
~~~~~~~~~~~

Search jobs are built only where ``ENABLE_SRCH`` is 1, that is with the
encoder. In a build without them, everything in this section is left out of
``ogc_seq``, its parts and ``ogc_rrec_join``: the search fields and the slot
flags, the entry reads and the entry offset, s0(A), the search end state,
the hit records and the hit and early counts of the done queue. The search
outputs are driven 0 there, and the job queues never dispatch a search.

A search job takes a slot like a decode, and each of its entries then goes
through the slots like the codewords of a segmented job. The front end reads
entry n from ``ogc_jobq`` (``srch_rd_en`` in ``FE_ENT_RD``, the entry in
``FE_ENT_DATA``), and ``ogc_seq`` writes A, K = A + 24, the entry index and
a last-entry flag into the slot record. The front end then runs code
construction with ``cc_req_dec`` 0 and rate recovery from ``IN_ADDR + 108 CCE`` with E = 108 << ``ALC``. Once
the slot is full, entry n + 1 claims the next free slot ahead of any new job,
so its construction, fetch and rate recovery overlap the decode of entry n.
The offset 108 CCE is formed as 64 CCE + 32 CCE + 8 CCE + 4 CCE, and the
address adder sits before the register that ``ogc_rrec`` loads at its start.

The start value s0(A) is formed in the slot record's parity-check field,
which a search does not use. ``ogc_seq`` loads the CRC24C register value
after 24 leading ones (0x32E241, bit i the coefficient of x^i) when it reads
the entry, and then shifts in one zero a cycle, A cycles in all, beside code
construction. The slot is not marked full before the A steps are done. The
decoder gets the register reversed, so that bit j of ``dec_syn0`` is the
coefficient of x^(23 - j).

The fields that are the same for every entry (A0, A1, ``NENT``, the RNTIs,
the start mask and ``FULL``) are kept once, in flops of ``ogc_seq``, from the
dispatch of the search until its last entry starts to decode. A second
search is not taken while an entry of the first one is full and waits for
the decoder (``srch_waiting``). The entries themselves stay in ``ogc_jobq``
and are read one at a time.

The back end starts an entry with ``dec_dl`` 1, ``dec_crc11``, ``dec_npc`` and
``dec_pc_pos`` 0, and the search fields above. A miss returns to
``BE_IDLE`` at its verdict. A hit goes to ``BE_TB`` and loads the join with
the entry index, ``verdict_rnti``, ``verdict_metric`` and the address
``OUT_ADDR + 32 h``, where h counts the record writes of the search so far.
The join places each traceback bit at its own index, because a search
traceback is not in index order, and drops indices of A and above. It keeps
payload bits 0 to 127 in its word register and bits 128 to 139 beside it,
and sends the record as two beats formed from these registers and the
header. The record waits in ``ST_RECORD`` until no record write and no
pending result write is open, so a record's answer is always the next
``wr_done_valid``, and at most one record write is open at a time.

.. list-table:: Search state in the back end
   :header-rows: 1

   * - Register
     - Meaning
   * - ``srch_end_reg``, ``srch_status_reg``, ``srch_id_reg``
     - The search has ended, with its status and job entry. The completion
       is pushed once traceback, the record and its answer are done.
   * - ``srch_hits_reg``
     - Record writes whose command was taken
   * - ``srch_early_reg``, ``srch_summed_reg``
     - Entries stopped early, and whether ``be_cycles_reg`` holds a sum of
       entry cycles
   * - ``srch_wr_err_reg``, ``record_open_reg``
     - A record write was answered with an error, and a record write is
       open

A search ends at the verdict of its last entry (``OK``, or ``WRITE_ERR``
after a record write error), at the skip of a slot whose entry ended in the
front end (``READ_ERR`` or ``ABORTED``), or when an abort stops its last
entry in the decoder. An entry that fails in the front end ends the search,
so its slot is marked as the last one, and the entries before it decode and
write their records first because the back end takes slots in order. No
decode starts and no slot is skipped while the end of a search waits to be
pushed. A first entry that fails in the front end completes the search from
there, as a first codeword does.

An abort reaches every entry of the search that is still in the front end or
in a slot, as it reaches both codewords of a segmented job. Only the last
of these reports. An entry stopped in the decoder, a full entry marked
``SL_SKIP`` and a dropped record report nothing unless they belong to the
last entry, because the later entries end the search. A record whose
command was raised is written to its end and counted in ``HITS``, and a
record dropped before its command is not.

Search jobs added 1,464 cells to ``ogc_seq`` and ``ogc_rrec_join`` in the
default build (6,161 against 4,697), measured by ``make synth-default``
against the revision before search jobs. Most of it is the search fields
(the four RNTIs take 64 flops), the record bits that traceback sets at their
own index, the two record beats, and the hit and early counts in the
completion queue. The small build, which has no search, measured 4,565
cells for the two units (``make synth-small``), and the default build
6,043 (``make synth-default``).

Abort
~~~~~

An abort names a job entry with ``dec_abort_valid`` and ``dec_abort_id``.
Each codeword of the job acts on it where it stands:

.. list-table:: Abort in the sequencer
   :header-rows: 1

   * - Codeword at the abort
     - Action
   * - In the front end (code construction, context check, rate recovery, waiting to claim a slot)
     - The abort is kept until the codeword ends. Code construction and a
       context check that has started run to their answer first. Rate recovery and the
       combining store get ``rr_abort`` and ``comb_abort`` together, and
       both must report done. A first codeword completes the job
       ``ABORTED``. A second codeword marks its slot ``SL_SKIP``.
   * - Full
     - The slot is marked ``SL_SKIP`` with status ``ABORTED``.
   * - Decoding, in either pass of an adaptive codeword or between them
     - ``dec_abort`` stops the decoder without a verdict and the slot is
       freed. A first codeword reports nothing, and its second codeword is
       skipped and completes the job ``ABORTED``. An abort in the cycle of a
       failing first-pass verdict takes precedence over the retry.
   * - Traceback, or the join packing the payload before its command
     - Traceback runs to its end and the join drops the payload instead of
       writing it. The back end completes the job ``ABORTED``. A first
       codeword is held as usual and cancelled through its second codeword.
   * - Write command raised, or data sent, up to the hand-over of the completion
     - The write runs to its last beat and the job completes with its own
       status, which ``ogc_jobq`` records as ``ABORTED``. A combining job
       frees its context at the hand-over.

The output buffer of an aborted job is thus unchanged unless the abort comes
after the write command was raised. In that case it holds the whole payload.

Short-code decoder
------------------

``ogc_rmd`` decodes short-code jobs (A from 1 to 11) for ``ogc_seq``, which
instantiates it beside its front and back ends. It has its own read and
write client ports, which ``ogc_seq`` multiplexes onto the read client of
rate recovery (``OGC_CLIENT_RREC``) and the result writer
(``OGC_CLIENT_RES``). It holds one job at a time, from its start to the
handshake of its completion.

.. list-table:: ogc_rmd ports
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``start_valid``, ``start_ready``
     - 1
     - Job handshake. Ready while the unit holds no job, from the ninth
       cycle after reset, because the unit clears its accumulators in the
       eight cycles before. The offer can fall without a transfer in the
       cycle that ``abort_valid`` names ``start_id``.
   * - ``start_id``
     - 4
     - Job table entry
   * - ``start_a``, ``start_qm``
     - 4, 4
     - A (1 to 11) and ``QM``. ``QM`` is valid for A of 1 or 2.
   * - ``start_e``, ``start_scale``
     - 14, 3
     - E (A to 8192) and ``SCALE``
   * - ``start_in_addr``, ``start_out_addr``
     - AW, AW
     - Buffer addresses
   * - ``abort_valid``, ``abort_id``
     - 1, 4
     - Engine abort, acted on when ``abort_id`` names the job held
   * - ``fetching``
     - 1
     - High from the cycle after the start handshake until the read of the
       job has given its last beat (or ended with an abort before its
       command was taken), while the unit owns the read client
   * - ``rd_cmd_*``, ``rd_data_*``
     - 
     - DMA read client port (section "DMA client ports"). One command of E
       bytes. ``rd_data_ready`` is high in every cycle of ``fetching``
       after the command, so the unit takes one beat a cycle.
   * - ``wr_cmd_*``, ``wr_data_*``, ``wr_done_*``
     - 
     - DMA write client port. One command of ceil(A / 8) bytes at the
       output address, one beat.
   * - ``done_valid``, ``done_ready``
     - 1
     - Completion handshake, after the write response
   * - ``done_id``, ``done_status``
     - 4, 4
     - ``OK``, ``READ_ERR``, ``WRITE_ERR`` or ``ABORTED``
   * - ``done_cycles``
     - 10
     - Cycles from the one after the last beat to the decision, 8 x
       2^max(0, A - 6) + 12 (20 for A up to 6, 268 for A = 11), 0 without a
       decision
   * - ``done_corr``, ``done_margin``
     - 11, 11
     - ``CORR`` and ``MARGIN``, 0 without a decision
   * - ``decide_event``
     - 1
     - Pulse at the decision

The unit sums each beat in the cycle it arrives, into 32 accumulators at
positions k mod P, kept in label order. The sums are exact. The six
accumulators that A = 1 and A = 2 use hold 19 to 21 bits
(``OGC_SHORT_ACC_W``), enough for all 8192 copies of one position, and the
other 26 hold 16 bits, because the block code gives a position at most 256
copies. A beat with P below 16 carries several copies of one position, which
an adder tree folds before the accumulators. Lanes of the last beat at and above E are dropped. After
the last beat each sum is shifted by ``SCALE`` and saturated to 6 bits,
positions that hold placeholders x are zeroed, and the decision runs as the
interface specification gives it: the sign of S_0 for A = 1, the four
correlations for A = 2, and for the block code, for each of the 2^max(0, A
- 6) combinations of basis sequences 6 to 10, a sign flip of the LLRs by
that combination, their permutation into label order (basis sequences 1 to
5 give each position a 5-bit label), a 32-point fast Hadamard transform,
and the largest magnitude among the outputs whose unused label bits are 0.
The sign of the chosen output gives payload bit 0 and its index payload
bits 1 to 5. The unit keeps the best and second-best correlations over every
combination for ``CORR`` and ``MARGIN``, and breaks ties toward the lowest
payload value. The decision comes at most 300 cycles after the last beat
for every A, in a number of cycles that depends only on A. The payload
write follows the decision.

.. list-table:: Abort of a short-code job in ogc_rmd
   :header-rows: 1

   * - Job at the abort
     - Action
   * - Read command not yet taken
     - The command is dropped and the job completes ``ABORTED``.
   * - Reading and summing
     - The remaining beats of the command are taken and dropped, then the
       job completes ``ABORTED``. ``fetching`` stays high until the last
       beat.
   * - Deciding, or decided with the write command not yet raised
     - The decision stops and the job completes ``ABORTED`` with no write.
       ``decide_event`` is not given if the decision had not been made.
   * - Write command raised, or data sent
     - The write runs to its response and the job completes with its own
       status, which ``ogc_jobq`` records as ``ABORTED``.

A read answered with an error completes the job ``READ_ERR`` after the last
beat, with no decision and no write. An abort during the read wins over a
read error, and the job completes ``ABORTED``. A write answered with an error
completes it ``WRITE_ERR`` with its cycles, ``CORR`` and ``MARGIN``.

``ogc_seq`` gives a dispatched short-code job to ``ogc_rmd`` and takes no
channel-buffer slot or code construction for it. It raises
``dec_job_ready`` for a short-code job when ``ogc_rmd`` is ready and no
polar job holds the read client or waits in the front end to start its
rate recovery, and for a polar job only while ``ogc_rmd`` is not fetching,
so the read client serves the jobs in dispatch order. ``ogc_seq`` carries
the read port of ``ogc_rrec`` (``rr_rd_cmd_valid``, ``rr_rd_cmd_ready``,
``rr_rd_cmd_addr``, ``rr_rd_cmd_len``, ``rr_rd_data_valid``,
``rr_rd_data_ready``) to the DMA read client port (``rd_cmd_*``,
``rd_data_valid``, ``rd_data_ready``) and selects ``ogc_rmd`` while it is
fetching. ``rd_data``, ``rd_data_last`` and ``rd_data_err`` go from the DMA
to ``ogc_rrec`` and ``ogc_seq`` both. The result writer takes one command at
a time from the back end or ``ogc_rmd`` and keeps it until its response.
The first of the two to offer a command gets the writer, the back end when
both offer in the same cycle, and the other waits with its command raised.
Completions of the back end and of ``ogc_rmd`` meet at ``dec_done``, with
the back end first in a cycle where both are offered. ``short_event`` is
``ogc_rmd``'s ``decide_event``.

Area
----

The block must stay under 150,000 standard cells in the default build and
under 80,000 in the small build, RAM macros excluded, counted on the routed
netlist of ``make pnr``. Each unit has an allocation of cells, which ``make
synth`` prints beside its cells in the synthesis that keeps the units apart
(the table is read from ``syn/budget.tsv``):

.. list-table:: Cell allocations
   :header-rows: 1

   * - Unit
     - Default build
     - Small build
   * - ``ogc_psum``
     - 12,000
     - 6,700
   * - ``ogc_llr``
     - 34,000
     - 14,000
   * - ``ogc_prune`` and ``ogc_dec_sched``
     - 8,000
     - 3,000
   * - ``ogc_enc``
     - 8,000
     - 0
   * - ``ogc_comb``
     - 5,000
     - 0
   * - ``ogc_rrec``
     - 9,000
     - 9,000
   * - ``ogc_froz``
     - 5,000
     - 5,000
   * - ``ogc_seq`` and ``ogc_rrec_join``
     - 4,000
     - 4,000
   * - ``ogc_dma``
     - 12,500
     - 10,000
   * - ``ogc_jobq``
     - 7,000
     - 7,000
   * - ``ogc_regs``
     - 3,000
     - 3,000
   * - Glue in ``ogc_dec`` and ``ogc_top``
     - 500
     - 500
   * - Simplified-node decoding (``ogc_dec_node``, ``ogc_dec_split``)
     - 12,000
     - 6,000
   * - Downlink search (``ogc_dl_walk``, ``ogc_dl_syn``, ``ogc_jobq_search``)
     - 8,000
     - 0
   * - Short-code decoding (``ogc_rmd``)
     - 6,000
     - 6,000
   * - Total
     - 134,000
     - 74,200

Layout adds cells of its own (tie cells, buffers, clock-tree and hold
cells), and the netlist of layout is optimized over the unit borders, so the
allocations are a guide to each unit's share and the block targets are
checked after layout. Short-code decoding has one allocation for
``ogc_rmd`` and for what it adds to ``ogc_seq``, ``ogc_jobq`` and
``ogc_regs``. The block targets after layout are under 150,000 and 80,000
cells. ``ogc_dma`` has
12,500 cells in the default build, because each of its client ports keeps an
output register, a two-entry command queue and its address in flops.
``ogc_psum`` has 6,700 cells in the small build, because at L = 4 its stores
of levels 5 to 7 hold 512 bits or less each, which the unit keeps in flops.
Simplified-node decoding has one allocation for everything it adds, which
``make synth`` prints against its two sub-units. The growth that the
feature brought to ``ogc_psum``, ``ogc_prune``, ``ogc_dec_sched`` and
``ogc_seq`` counts against it too, and the known issues list the cells of
each part, because the feature is over its allocation.

RAM placement
~~~~~~~~~~~~~

Every array sits behind ``ogc_ram_sp`` (single port) or ``ogc_ram_1r1w``
(one read and one write port), which choose flops or a tiling of ASAP7
fakeram macros at elaboration. The rule is as follows:

#. The wrapper tiles the array with each macro of its family and keeps the
   tiling of least total LEF area (``SIZE`` of the macro's LEF times the
   number of tiles). ``ogc_ram_sp`` picks among the single-port fakeram
   macros and ``ogc_ram_1r1w`` among the fakeregfile macros.
#. An array of 4,096 bits or more is always placed in that tiling, because
   the layout flow refuses a memory of that size in cells.
#. A smaller array is placed in macros only where the tiling takes less than
   half the area of the same bits in flops. A flop bit is counted as
   0.45 um2, which is a ``DFFHQNx1_ASAP7_75t_R`` (0.29 um2) with its share of
   the write enable and the read select.

The margin of a factor of two covers what the tiling adds around the macros
(the halo kept free in layout, the row select and the output multiplexer of a
tiling of several rows) and the routing that the macro pins draw. Some arrays
of the block:

.. list-table:: Flops against macros for arrays under 4,096 bits
   :header-rows: 1

   * - Array
     - Shape
     - Flops (um2)
     - Least tiling (um2)
     - Placed in
   * - Completion counters of ``ogc_regs``, abort bits of ``ogc_jobq``
     - 16 x 32 and 32 x 32, one read and one write port
     - 230.4 and 460.8
     - 102.1, one ``fakeregfile_32x46``
     - Macros
   * - Search entries of ``ogc_jobq`` (``ENABLE_ENC`` = 1)
     - 32 x 88, one read and one write port
     - 1,267.2
     - 204.3, two ``fakeregfile_32x46``
     - Macros
   * - Search fields of ``ogc_jobq`` (``ENABLE_ENC`` = 1)
     - 16 x 57, one read and one write port
     - 410.4
     - 204.3, two ``fakeregfile_32x46``
     - Macros
   * - Transform staging of ``ogc_enc_core``
     - 8 x 64, one read and one write port
     - 230.4
     - 204.3, two ``fakeregfile_32x46``
     - Flops
   * - Partial-sum store of level 8 at L = 4
     - 16 x 64, single port
     - 460.8
     - 136.2, two ``fakeram_32x46``
     - Macros
   * - Partial-sum store of level 8 at L = 8
     - 16 x 128, single port
     - 921.6
     - 204.3, three ``fakeram_32x46``
     - Macros

The areas in the table are computed by the wrapper's own rule from the LEF
``SIZE`` of each macro. ``make synth`` and ``make pnr`` report the macro count
and LEF area of each build beside its standard cells.

Files
-----

RTL sits in ``rtl/<unit>/`` with one module per file. ``rtl/ogc.f`` lists the
design, ``dv/models/ogc_macro_models.v`` models the RAM macros for
simulation, and bound checkers sit in ``dv/checkers/``. The sequencer
consists of ``rtl/seq/ogc_seq.v`` (slot table and RAMs), ``ogc_seq_front.v``,
``ogc_seq_back.v``, ``ogc_seq_short.v`` (dispatch between the front end and
``ogc_rmd``, the read-client multiplexer, the result-writer arbitration and
the completion merge) and ``ogc_rrec_join.v``, which are listed in
``rtl/seq/seq.f``. Its checkers ``dv/checkers/ogc_seq_chk.sv`` and
``dv/checkers/ogc_seq_short_chk.sv`` are bound to ``ogc_seq``. The
short-code decoder ``rtl/rmd/ogc_rmd.v`` is listed in ``rtl/rmd/rmd.f``.

The DMA is split at its client ports. ``ogc_dma_rd_client`` holds one read
client's command queue, burst splitter, buffer pointers, realign state and
output queue. ``ogc_dma_rd`` holds the AR issue, the receive buffer, the
realign scheduler and the shared realign stage. ``ogc_dma_wr_client`` holds
one write client's command state, burst gather and done reporting.
``ogc_dma_wr`` holds the slot pool, the slot buffer, and the AW, W and B
stages. Synthesis flattens both client modules into their engines.
