==================================
Salween-HN Interface Specification
==================================

Salween-HN is one home slice of a coherent fabric. It is the point of
coherence and serialization for the lines whose addresses hash to it. It
serves 16 caching agents (CA, agent IDs 0 to 15), each with a MOESI cache of
64-byte lines, and four I/O-coherent agents (IO, agent IDs 16 to 19) that read
and write coherently but never cache. The home tracks which CAs hold each line
in a 2,048-set, 16-way snoop filter, runs every transaction in one of 128
trackers, reaches memory through an AXI4 master and is configured through an
APB4 slave.

This document specifies what you see at the ports and registers. You can build
the agent models, the memory model, the reference model and the checkers from
it without reading the RTL. Field names, widths and encodings match the RTL
package ``shn_pkg``.

The design has one clock (``clk``, 360 MHz) and one synchronous, active-low
reset (``rst_n``). Every port signal is sampled on the rising edge of ``clk``.

Sizes
=====

The parameters of ``shn_top`` set the sizes below. This document gives every
figure at the default sizes, and the block refuses to elaborate at a size
outside the supported range. Flit and register fields keep their widths at
every size.

.. list-table:: Size parameters
   :header-rows: 1
   :widths: 24 18 18 40

   * - Parameter
     - Default
     - Supported
     - Limited by
   * - ``SETS``
     - 2,048
     - 16 to 2,048, a power of two
     - the tag, and the set index taken from the line's low bits
   * - ``POOL_VECTORS``
     - 1,024
     - 4 to 1,024
     - the vector index
   * - ``TRACKERS``
     - 128
     - 32 to 128
     - the admission counts, and the tracker ``htid`` range
   * - ``VICTIMS``
     - 16
     - 4 to 16
     - one kept entry for each partition, and the victim ``htid`` range
   * - ``READ_IDS``, ``WRITE_IDS``
     - 64
     - 2 to 64
     - the 6-bit AXI IDs
   * - ``STREAMS``
     - 32
     - 2 to 32, a power of two
     - the 5-bit ``stream`` field

Trackers are ``htid`` 0 to ``TRACKERS`` - 1, and victim entries are ``htid``
128 to 128 + ``VICTIMS`` - 1. An RSP_IN or DAT_IN flit with an ``htid`` in
neither range is unexpected (see Errors). With fewer than 32 streams, the home
orders writes by the low bits of ``stream``, so writes whose stream numbers
differ only in the upper bits are ordered together.

Fabric port
===========

The fabric port connects the home to all 20 agents. Each flit carries the
agent ID of its source or destination, and the fabric routes it. Data sent
from one agent to another (direct cache-to-cache transfer) never crosses this
port.

Channels and credits
--------------------

The port has seven channels. Each channel carries at most one flit per cycle,
signalled by a valid bit, and has no ready signal. A sender may send a flit
only while it holds a credit for that channel, and the flit uses one credit.
Every credit counter starts full when reset ends, so a flit may be sent in the
first cycle after reset. The receiver returns credits with one-cycle pulses,
at most one per channel per cycle. While ``rst_n`` is low the home returns no
credit, accepts no flit and sends no flit.

.. list-table:: Channels
   :header-rows: 1
   :widths: 10 12 28 18 10 22

   * - Channel
     - Direction
     - Top ports
     - Credits held by
     - Initial credits
     - Credit return
   * - REQ
     - agent to home
     - ``req_valid``, ``req_flit[80:0]``
     - each agent (one counter per agent)
     - 4 per agent
     - CRD channel
   * - CRD
     - home to agent
     - ``crd_valid``, ``crd_agent[4:0]``
     - none
     - none
     - none
   * - RSP_IN
     - agent to home
     - ``rsp_in_valid``, ``rsp_in_flit[24:0]``
     - fabric (one pool)
     - 16
     - ``rsp_in_crd_rtn``
   * - DAT_IN
     - agent to home
     - ``dat_in_valid``, ``dat_in_flit[303:0]``
     - fabric (one pool)
     - 16 beats
     - ``dat_in_crd_rtn``
   * - SNP
     - home to agent
     - ``snp_valid``, ``snp_flit[70:0]``
     - home
     - 16
     - ``snp_crd_rtn``
   * - RSP_OUT
     - home to agent
     - ``rsp_out_valid``, ``rsp_out_flit[27:0]``
     - home
     - 16
     - ``rsp_out_crd_rtn``
   * - DAT_OUT
     - home to agent
     - ``dat_out_valid``, ``dat_out_flit[280:0]``
     - home
     - 16 beats
     - ``dat_out_crd_rtn``

Each agent owns four request credits, which match its four entries in the
home's 80-entry request buffer. A CRD pulse (``crd_valid`` high) returns one
request credit to the agent named by ``crd_agent``. The home returns it when
the request leaves the request buffer, whether the request is then admitted,
retried or dropped as an error.

The request buffer passes one request a cycle to the pipeline input, the
head of one agent. An agent's head is the oldest of its waiting requests
with ``allow_retry`` clear, which are resent on a credit grant, or its
oldest waiting request when none of those waits. A resent request therefore
passes the fresh requests of its agent that arrived before it, and its
reserved tracker does not wait for them. It passes no request that arrived
before the retried request did, because that request was retried after it
left the buffer and fresh requests leave in the order they arrive. A head's
class is the ``qos`` of the request at the head. Heads of the two QoS
classes are picked by weighted round-robin with the weights
``QOS_CTRL.WEIGHT0`` and ``WEIGHT1``, and heads of one class by round-robin
among agents.

An agent's age counts the cycles in which it has a head, from 0 in the
first cycle after its last pick or after a cycle in which none of its
requests waited. A head whose agent's age is ``QOS_CTRL.AGING_LIMIT`` or
more is aged, and aged heads are picked before any other, by round-robin
among agents. A resent request that takes the head's place keeps the age.
While the limit is unchanged, at most ``AGING_LIMIT`` + 19 requests of other
agents are therefore picked from the cycle in which an agent gets a head
until its next pick, and at most 1,042 in any case, because the age stops at
1,023. An agent with a request waiting gets a head in the cycle after its
previous pick. A request that arrives while its agent has no request
waiting becomes the head in the cycle after its arrival, and one that
arrives in the cycle in which its agent's last waiting request is picked
becomes the head in the next cycle, by either rule. A resent request that
arrives while only fresh requests of its agent wait also becomes the head
in the cycle after its arrival. A request is therefore never picked in the
cycle in which it arrives. A fresh request is passed by every resent request
of its agent that arrives while it waits, so its own wait grows with the
retried requests that its agent resends meanwhile. The CRD pulse of a picked
request follows one cycle after the pick.

The home returns an RSP_IN credit after it has taken the flit, and RSP_IN is
never held back by anything else. The home returns a DAT_IN credit when the
beat has left its 16-beat inbound buffer for the data buffer or the write-back
buffer. Because the home asks for data only after it has reserved the space
for it, inbound data never waits for an outbound channel.

The home keeps one of its 16 SNP credits for forwarding snoops. The fabric
must return SNP, RSP_OUT and DAT_OUT credits without waiting for anything on
the inbound channels. The fabric may deliver home-to-agent flits in any
order, except that ``RSPO_RETRY`` flits to one agent arrive in the order the
home sent them.

Flit formats
------------

Every flit is a packed vector. Fields are listed most significant first. A
field that a message does not use is sent as zero, and the home ignores it on
inbound flits.

.. list-table:: REQ flit (81 bits)
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``opcode``
     - [80:77]
     - 4
     - request opcode (``req_op_e``)
   * - ``src``
     - [76:72]
     - 5
     - requesting agent
   * - ``txn``
     - [71:64]
     - 8
     - the agent's transaction ID, returned in every answer
   * - ``addr``
     - [63:16]
     - 48
     - byte address. Bits [5:0] are zero except for atomics. The line
       address is ``addr[47:6]``.
   * - ``qos``
     - [15]
     - 1
     - QoS class, 0 or 1
   * - ``allow_retry``
     - [14]
     - 1
     - 1 for a fresh request. 0 for a request resent after a credit grant.
   * - ``stream``
     - [13:9]
     - 5
     - write stream (``REQ_WR_FULL`` and ``REQ_WR_PARTIAL`` only)
   * - ``amo``
     - [8:6]
     - 3
     - atomic operation (``REQ_ATOMIC`` only, ``amo_op_e``)
   * - ``stash``
     - [5]
     - 1
     - 1 when the write names a stash target (``REQ_WR_FULL`` and
       ``REQ_WR_PARTIAL`` only, see Stashing writes)
   * - ``stash_target``
     - [4:0]
     - 5
     - agent ID of the stash target, which must be a CA

.. list-table:: SNP flit (71 bits)
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``opcode``
     - [70:68]
     - 3
     - snoop opcode (``snp_op_e``)
   * - ``dst``
     - [67:63]
     - 5
     - snooped CA, 0 to 15
   * - ``htid``
     - [62:55]
     - 8
     - home transaction ID, to be echoed in the answer
   * - ``line``
     - [54:13]
     - 42
     - line address
   * - ``fwd_agent``
     - [12:8]
     - 5
     - requester that receives forwarded data (forwarding snoops only)
   * - ``fwd_txn``
     - [7:0]
     - 8
     - requester's ``txn`` (forwarding snoops only)

.. list-table:: RSP_IN flit (25 bits)
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``opcode``
     - [24:22]
     - 3
     - response opcode (``rsp_in_op_e``)
   * - ``src``
     - [21:17]
     - 5
     - responding agent
   * - ``htid``
     - [16:9]
     - 8
     - home transaction ID of the snoop or of the completed transaction
   * - ``txn``
     - [8:1]
     - 8
     - ``RSPI_STASH_TAKE`` only: the CA's transaction ID for the stash
       beats
   * - ``dirty``
     - [0]
     - 1
     - ``RSPI_SNP_DATA`` only: 1 when the returned line may be newer than
       memory (see Snoop answers of a CA)

.. list-table:: DAT_IN flit (304 bits, one beat)
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``src``
     - [303:299]
     - 5
     - sending agent
   * - ``htid``
     - [298:291]
     - 8
     - home transaction ID from the data-buffer grant or the snoop
   * - ``beat``
     - [290]
     - 1
     - 0 for line bytes 0 to 31, 1 for bytes 32 to 63
   * - ``kind``
     - [289]
     - 1
     - ``DATI_WRITE`` (0) or ``DATI_SNOOP`` (1)
   * - ``dirty``
     - [288]
     - 1
     - snoop beats: copy of the ``dirty`` bit of ``RSPI_SNP_DATA``. Zero on
       write beats. The home uses the RSP_IN copy to decide whether memory
       is written. It uses the beat's copy only to keep a dirty beat of a
       victim when another CA's beat arrives for it (see Transactions).
   * - ``be``
     - [287:256]
     - 32
     - byte enables, bit *i* for byte *i* of the beat
   * - ``data``
     - [255:0]
     - 256
     - data, byte *i* in bits [8\ *i*\ +7 : 8\ *i*]

.. list-table:: RSP_OUT flit (28 bits)
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``opcode``
     - [27:25]
     - 3
     - response opcode (``rsp_out_op_e``)
   * - ``dst``
     - [24:20]
     - 5
     - agent addressed
   * - ``txn``
     - [19:12]
     - 8
     - the request's ``txn`` (zero in ``RSPO_CREDIT_GRANT``)
   * - ``htid``
     - [11:4]
     - 8
     - home transaction ID (the tracker of the request)
   * - ``state``
     - [3:2]
     - 2
     - granted state (``grant_e``), ``RSPO_COMP`` only
   * - ``qos``
     - [1]
     - 1
     - class of a retry or credit grant
   * - ``err``
     - [0]
     - 1
     - ``RSPO_WRITE_COMP`` only: the memory write or the merged data failed

.. list-table:: DAT_OUT flit (281 bits, one beat)
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``dst``
     - [280:276]
     - 5
     - receiving agent
   * - ``txn``
     - [275:268]
     - 8
     - the request's ``txn``, or the target's ``txn`` from its take answer
       for stash beats
   * - ``htid``
     - [267:260]
     - 8
     - home transaction ID, to be echoed in ``RSPI_COMP_ACK``
   * - ``beat``
     - [259]
     - 1
     - 0 for line bytes 0 to 31, 1 for bytes 32 to 63
   * - ``state``
     - [258:257]
     - 2
     - granted state (``grant_e``)
   * - ``err``
     - [256]
     - 1
     - the data is not valid (memory read error or uncorrectable data
       buffer error)
   * - ``data``
     - [255:0]
     - 256
     - data, byte *i* in bits [8\ *i*\ +7 : 8\ *i*]

A line is two beats. Multi-byte values are little-endian. Forwarded data uses
the DAT_OUT format with ``dst`` and ``txn`` taken from the snoop's
``fwd_agent`` and ``fwd_txn``, the snoop's ``htid``, and ``err`` zero. The two
beats of a line may arrive in either order, and beats of different lines may
interleave. This holds for DAT_IN, DAT_OUT and forwarded data.

Encodings
---------

.. list-table:: Request opcodes (``req_op_e``)
   :header-rows: 1
   :widths: 22 8 14 56

   * - Opcode
     - Value
     - Sent by
     - Meaning
   * - ``REQ_RD_SHARED``
     - 4'h1
     - CA in I
     - read a copy. Granted S, or E when no other CA holds the line.
   * - ``REQ_RD_UNIQUE``
     - 4'h2
     - CA in I
     - read with ownership. Granted E or M.
   * - ``REQ_UPGRADE``
     - 4'h3
     - CA in S or O
     - obtain ownership of a held copy. Granted E or M, with data if the
       copy was lost on the way.
   * - ``REQ_WRITE_BACK``
     - 4'h4
     - CA in M or O
     - write back and drop the line
   * - ``REQ_EVICT``
     - 4'h5
     - CA in S or E
     - drop a clean line
   * - ``REQ_RD_ONCE``
     - 4'h8
     - IO
     - read a snapshot, nothing cached
   * - ``REQ_WR_FULL``
     - 4'h9
     - IO
     - write unique, every byte of the line
   * - ``REQ_WR_PARTIAL``
     - 4'hA
     - IO
     - write unique, bytes selected by the byte enables
   * - ``REQ_ATOMIC``
     - 4'hC
     - any agent
     - 64-bit atomic executed at the home

Every other request opcode is reserved.

.. list-table:: Atomic operations (``amo_op_e``)
   :header-rows: 1
   :widths: 22 8 70

   * - Operation
     - Value
     - New value of the doubleword
   * - ``AMO_ADD``
     - 0
     - old + operand, modulo 2\ :sup:`64`
   * - ``AMO_SMIN``
     - 1
     - the smaller of old and operand, as signed 64-bit integers
   * - ``AMO_SMAX``
     - 2
     - the larger, signed
   * - ``AMO_UMIN``
     - 3
     - the smaller, unsigned
   * - ``AMO_UMAX``
     - 4
     - the larger, unsigned
   * - ``AMO_SWAP``
     - 5
     - operand
   * - ``AMO_CAS``
     - 6
     - swap value if old equals the compare value, else old

Value 7 is reserved.

.. list-table:: Snoop opcodes (``snp_op_e``)
   :header-rows: 1
   :widths: 22 8 70

   * - Opcode
     - Value
     - The snooped CA must
   * - ``SNP_FWD_SHARED``
     - 1
     - send the line to ``fwd_agent`` with state S, end in O, answer
       ``RSPI_SNP_FWD``
   * - ``SNP_FWD_UNIQUE``
     - 2
     - send the line to ``fwd_agent`` with state M, end in I, answer
       ``RSPI_SNP_FWD``
   * - ``SNP_FWD_ONCE``
     - 3
     - send the line to ``fwd_agent`` with state I, keep its own state,
       answer ``RSPI_SNP_FWD``
   * - ``SNP_INV``
     - 4
     - end in I without sending data, answer ``RSPI_SNP_ACK``
   * - ``SNP_INV_HOME``
     - 5
     - end in I. From M, E or O, answer ``RSPI_SNP_DATA`` and send the line
       to the home. From S or I, answer ``RSPI_SNP_ACK``.
   * - ``SNP_STASH``
     - 6
     - answer ``RSPI_STASH_TAKE`` or ``RSPI_STASH_DECLINE`` (see Stashing
       writes)

.. list-table:: Inbound response opcodes (``rsp_in_op_e``)
   :header-rows: 1
   :widths: 22 8 70

   * - Opcode
     - Value
     - Meaning
   * - ``RSPI_SNP_ACK``
     - 1
     - snoop done, nothing sent. The line is now I, or unchanged after
       ``SNP_FWD_ONCE``.
   * - ``RSPI_SNP_FWD``
     - 2
     - forwarding snoop done, both beats sent to the requester
   * - ``RSPI_SNP_DATA``
     - 3
     - snoop done, two DAT_IN beats of kind ``DATI_SNOOP`` with the same
       ``htid`` are sent. ``dirty`` is 1 when the line may be newer than
       memory (see Snoop answers of a CA).
   * - ``RSPI_COMP_ACK``
     - 4
     - the requester has received everything owed for its
       ``REQ_RD_SHARED``, ``REQ_RD_UNIQUE``, ``REQ_UPGRADE`` or
       ``REQ_RD_ONCE``, or both stash beats
   * - ``RSPI_STASH_TAKE``
     - 5
     - the CA takes the offered stash. ``txn`` names the stash beats.
   * - ``RSPI_STASH_DECLINE``
     - 6
     - the CA declines the offered stash

.. list-table:: Outbound response opcodes (``rsp_out_op_e``)
   :header-rows: 1
   :widths: 22 8 70

   * - Opcode
     - Value
     - Meaning
   * - ``RSPO_COMP``
     - 1
     - completion with ``state``: E or M for an upgrade, M for a read unique
       whose data was forwarded, I for an evict
   * - ``RSPO_COMP_STALE``
     - 2
     - write-back from a CA that is no longer the owner. Drop the data and
       send nothing.
   * - ``RSPO_DBUF_GRANT``
     - 3
     - send your data now, with this ``htid``: write-back data, I/O write
       data or atomic operands
   * - ``RSPO_ORDER_ACK``
     - 4
     - the I/O write is ordered. The next write of its stream may be sent.
   * - ``RSPO_WRITE_COMP``
     - 5
     - final completion of an I/O write
   * - ``RSPO_RETRY``
     - 6
     - request refused. Keep it and wait for a credit grant of class
       ``qos``.
   * - ``RSPO_CREDIT_GRANT``
     - 7
     - one retried request of class ``qos`` may be resent with
       ``allow_retry`` clear

Value 0 of every response and snoop opcode is reserved.

.. list-table:: Other encodings
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Values
   * - ``state`` (``grant_e``)
     - ``ST_I`` = 0, ``ST_S`` = 1, ``ST_E`` = 2, ``ST_M`` = 3
   * - ``kind`` (``dat_in_kind_e``)
     - ``DATI_WRITE`` = 0 (write-back, I/O write or atomic operand, bytes
       selected by ``be``), ``DATI_SNOOP`` = 1 (snoop data, full line)
   * - ``htid``
     - 0 to ``TRACKERS`` - 1 name a tracker, 128 to 128 + ``VICTIMS`` - 1 a
       victim entry (0 to 127 and 128 to 143 at the default sizes)

Agent rules
-----------

The home relies on the following rules. The agent models must obey them, and
a checker in the testbench should flag any breach.

#. An agent does not reuse a ``txn`` while a transaction with that ``txn`` is
   outstanding. A retried request keeps its ``txn`` until it is resent and
   completed.
#. A CA sends ``REQ_RD_SHARED`` and ``REQ_RD_UNIQUE`` only for a line it holds
   in I, ``REQ_UPGRADE`` only from S or O, ``REQ_WRITE_BACK`` only from M or O,
   and ``REQ_EVICT`` only from S or E. ``REQ_RD_ONCE``, ``REQ_WR_FULL`` and
   ``REQ_WR_PARTIAL`` come only from IO agents. ``REQ_ATOMIC`` may come from
   any agent in any state, and the home invalidates the requester's own copy
   too.
#. A CA has at most one outstanding request per line, and sends no new
   request for a line while it has an eviction of that line outstanding.
   A write-back is outstanding until its data has been sent or
   ``RSPO_COMP_STALE`` has arrived, and an evict until ``RSPO_COMP``.
#. A CA reports every eviction, with ``REQ_EVICT`` for S or E and
   ``REQ_WRITE_BACK`` for M or O. Until the home answers, the line stays in the
   CA's eviction buffer and snoops are answered from there. A CA may change E
   to M silently, and nothing else silently. The buffer of a ``REQ_EVICT``
   is never written, so its line is never newer than memory, also after it
   has forwarded the line and holds it in O.
#. A CA answers every snoop without waiting for any of its own requests or
   for DAT_IN credits, as in the table below. A snoop of a line that the CA
   has requested but not yet received is answered at once from the current
   state (I for a read, S or O for an upgrade).
#. An agent always sinks RSP_OUT, DAT_OUT and forwarded data, and the fabric
   returns their credits whatever the state of the inbound channels.
#. An agent sends ``RSPI_COMP_ACK`` (with the ``htid`` it received) after it
   has received everything its ``REQ_RD_SHARED``, ``REQ_RD_UNIQUE``,
   ``REQ_UPGRADE`` or ``REQ_RD_ONCE`` is owed. A unique grant whose data was
   forwarded is owed both the forwarded beats and ``RSPO_COMP`` from the home.
   The CA may read the forwarded data at once, but it neither writes the line
   nor sends ``RSPI_COMP_ACK`` before both have arrived.
#. An agent sends DAT_IN write beats only after ``RSPO_DBUF_GRANT`` and with
   its ``htid``, and snoop beats only for a snoop it answered with
   ``RSPI_SNP_DATA``.
#. A CA with an upgrade outstanding accepts either answer: ``RSPO_COMP``
   without data, or data (two DAT_OUT beats, or forwarded beats followed by
   ``RSPO_COMP``) when its copy was invalidated while the upgrade was in
   flight.
#. A CA accepts two DAT_OUT beats with state I from the home as the answer to
   ``REQ_RD_SHARED``, ``REQ_RD_UNIQUE`` or ``REQ_UPGRADE`` (see Poisoned way
   mask). It uses the data once, keeps no copy and answers
   ``RSPI_COMP_ACK``.
#. An IO agent sends the next write of a stream only after
   ``RSPO_ORDER_ACK`` for the previous write of that stream, whichever IO
   agent sent it.
#. After ``RSPO_RETRY`` an agent keeps the request and resends it only after
   a ``RSPO_CREDIT_GRANT`` of the same class. For each credit grant it sends
   exactly one retried request of that class, with ``allow_retry`` clear,
   and it sends the oldest one, the one it sent first. Every retried request
   is resent in the end.
   The home sends a retry ahead of any grant that answers it, but the fabric
   may deliver the two in either order. An agent that receives a grant while
   it holds no retried request of that class keeps the grant and uses it for
   its next retry of that class.
#. A CA answers ``SNP_STASH`` and receives stash beats as Stashing writes
   describes.

.. list-table:: Snoop answers of a CA
   :header-rows: 1
   :widths: 20 14 46 20

   * - Snoop
     - CA state
     - CA sends
     - CA ends in
   * - ``SNP_FWD_SHARED``
     - M, E or O
     - two beats to ``fwd_agent`` with state S, then ``RSPI_SNP_FWD``
     - O
   * - ``SNP_FWD_UNIQUE``
     - M, E or O
     - two beats to ``fwd_agent`` with state M, then ``RSPI_SNP_FWD``
     - I
   * - ``SNP_FWD_ONCE``
     - M, E or O
     - two beats to ``fwd_agent`` with state I, then ``RSPI_SNP_FWD``
     - unchanged
   * - ``SNP_INV``
     - any
     - ``RSPI_SNP_ACK``
     - I
   * - ``SNP_INV_HOME``
     - M or O, in the cache or in the eviction buffer of a
       ``REQ_WRITE_BACK``
     - ``RSPI_SNP_DATA`` with ``dirty`` 1, two ``DATI_SNOOP`` beats with all
       byte enables set
     - I
   * - ``SNP_INV_HOME``
     - E, or O in the eviction buffer of a ``REQ_EVICT``
     - ``RSPI_SNP_DATA`` with ``dirty`` 0, two ``DATI_SNOOP`` beats
     - I
   * - ``SNP_INV_HOME``
     - S or I
     - ``RSPI_SNP_ACK``
     - I

An eviction buffer answers snoops until ``RSPO_COMP`` arrives, which can be
after the home has processed the ``REQ_EVICT`` and another CA has taken the
line and written it. The O copy of such a buffer is then older than memory,
so it is answered with ``dirty`` 0 to keep a broadcast victim from writing it.

The home sends a forwarding snoop only to the CA its filter names as owner,
and that CA holds the line in M, E or O (possibly in its eviction buffer). A
CA that receives a forwarding snoop in S or I has found a home fault and
answers ``RSPI_SNP_ACK``, which the home logs as a protocol error.

The same holds for the ``SNP_INV_HOME`` that a request sends to the owner
(for a partial write, an atomic, or an upgrade under a broadcast entry with
an owner). The owner must answer it with ``RSPI_SNP_DATA``, because the home
does not use memory data for that request. An ``RSPI_SNP_ACK`` from the owner is
logged as code 13 and still ends its snoop. The request then completes as
after a failed memory read, with the error flags given in Errors, and never
waits for the missing line. Every byte of the line that the requester did not
send reads as zero, both in the flagged DAT_OUT beats of an atomic or upgrade
and in the line that a partial write writes to memory.

Message flows
-------------

The table lists what you see on the port for each request on its main path.
Arrows name the sender and receiver. "Home" messages to the requester use its
``txn`` and the request's tracker as ``htid``. Which snoops are sent, and the
granted state, depend on the filter state found (see Transactions).

.. list-table:: Message flows
   :header-rows: 1
   :widths: 26 74

   * - Request and case
     - Messages in order
   * - ``REQ_RD_SHARED``, owner X
     - home to X ``SNP_FWD_SHARED``. X to requester two beats (S), X to home
       ``RSPI_SNP_FWD``. Requester to home ``RSPI_COMP_ACK`` after both
       beats.
   * - ``REQ_RD_SHARED``, no owner
     - home to requester two DAT_OUT beats (S, or E on a miss, or I on a miss
       whose mask ways are all poisoned). Requester to home
       ``RSPI_COMP_ACK``.
   * - ``REQ_RD_UNIQUE``, owner X
     - home to X ``SNP_FWD_UNIQUE`` and to every other holder ``SNP_INV``,
       in the same cycle or in any order. X to requester two beats (M). Every
       snooped CA answers. Home to requester ``RSPO_COMP`` (M) after the last
       answer. Requester to home ``RSPI_COMP_ACK`` after the beats and the
       completion.
   * - ``REQ_RD_UNIQUE``, no owner
     - home to every holder ``SNP_INV``. Home to requester two DAT_OUT beats
       (E, or I on a miss whose mask ways are all poisoned) after every
       acknowledgment. Requester ``RSPI_COMP_ACK``.
   * - ``REQ_UPGRADE``, requester listed
     - home to every other holder ``SNP_INV``. Home to requester
       ``RSPO_COMP`` (M if there was an owner, else E) after every
       acknowledgment. Requester ``RSPI_COMP_ACK``.
   * - ``REQ_UPGRADE``, requester not listed
     - as ``REQ_RD_UNIQUE``, with data. Under a broadcast entry with an
       owner X, home to X ``SNP_INV_HOME`` and to every other CA
       ``SNP_INV``. Home to requester two DAT_OUT beats (M) after every
       answer. Requester ``RSPI_COMP_ACK``.
   * - ``REQ_WRITE_BACK`` from the owner
     - home to requester ``RSPO_DBUF_GRANT``. Requester to home two DAT_IN
       beats (``DATI_WRITE``, all byte enables set). The requester's part
       ends there.
   * - ``REQ_WRITE_BACK`` from a non-owner
     - home to requester ``RSPO_COMP_STALE``
   * - ``REQ_EVICT``
     - home to requester ``RSPO_COMP`` (I)
   * - ``REQ_RD_ONCE``, owner X
     - home to X ``SNP_FWD_ONCE``. X to requester two beats (I), X to home
       ``RSPI_SNP_FWD``. Requester ``RSPI_COMP_ACK``.
   * - ``REQ_RD_ONCE``, no owner
     - home to requester two DAT_OUT beats (I). Requester ``RSPI_COMP_ACK``.
   * - ``REQ_WR_FULL``, ``REQ_WR_PARTIAL``
     - home to requester ``RSPO_DBUF_GRANT`` at admission. Requester to home
       two DAT_IN beats (``DATI_WRITE``). Home to holders ``SNP_INV``, and
       for a partial write ``SNP_INV_HOME`` to the owner. Home to requester
       ``RSPO_ORDER_ACK``, then ``RSPO_WRITE_COMP`` after the memory write.
   * - ``REQ_WR_FULL``, ``REQ_WR_PARTIAL`` with a stash
     - as above up to ``RSPO_ORDER_ACK``. Once the line is merged, home to
       target ``SNP_STASH``. Target to home ``RSPI_STASH_TAKE`` or
       ``RSPI_STASH_DECLINE``. After a take, home to target two DAT_OUT
       beats (M, or I after a cancel) and target to home ``RSPI_COMP_ACK``.
       Home to requester ``RSPO_WRITE_COMP`` at the end (see Stashing
       writes).
   * - ``REQ_ATOMIC``
     - home to requester ``RSPO_DBUF_GRANT`` at admission. Requester to home
       one DAT_IN beat with the operands. Home to holders ``SNP_INV``, to
       the owner ``SNP_INV_HOME``. Home to requester one DAT_OUT beat with
       the old value (state I).
   * - Refused request
     - home to requester ``RSPO_RETRY`` (``qos`` of the request). Later home
       to requester ``RSPO_CREDIT_GRANT`` (``qos``). Requester resends one
       retried request of that class with ``allow_retry`` clear.
   * - Victim (back-invalidation)
     - home to every non-owner holder ``SNP_INV`` and to the owner
       ``SNP_INV_HOME``, or ``SNP_INV_HOME`` to all 16 CAs for a broadcast
       entry, with ``htid`` 128 to 143. Dirty data goes to memory.

An atomic and a write-back are not acknowledged with ``RSPI_COMP_ACK``. The
DAT_OUT beat with the old value is the atomic's only answer, and the data-
buffer grant is the last message of a write-back that the CA sees.

Transactions
============

Filter entry
------------

For every line that a CA may hold, the filter keeps one entry. You cannot read
the filter from a port, but its content decides every snoop, and a checker
can compare it with the agents' caches. The entry has an owner field and a
sharer set. The owner field names the one CA that may hold the line in M, E or
O, which is the CA that supplies data. It is exact in every mode. The sharer
set lists the other holders and never includes the owner. A CA counts as
listed only when the owner field or the sharer set names it. A line's set is
line address bits [10:0] XOR bits [21:11], and its tag is bits [41:11]. For
another ``SETS`` value, the set is the low log2(``SETS``) bits XOR the next
log2(``SETS``) bits, and the tag is every bit above the low log2(``SETS``).

.. list-table:: Entry modes
   :header-rows: 1
   :widths: 16 84

   * - Mode
     - Sharer set
   * - Pointer
     - up to two sharers, each in a pointer
   * - Full map
     - a 16-bit vector taken from the 1,024-vector pool
   * - Broadcast
     - unknown. Any CA may hold the line in S, and only the owner is listed.
   * - Poisoned
     - the tag word was lost. The way matches no line and is never a victim.

The filter follows these rules:

* A third sharer takes a vector from the pool, and the entry moves to full
  map. When the pool is empty, or the partition already holds its pool limit
  of vectors, the entry becomes broadcast instead.
* A vector is released when the sharers drop to two or fewer (the entry
  returns to pointer mode) or when the entry is invalidated.
* An entry leaves broadcast mode only when a unique request makes the
  requester the sole holder, or when the entry is invalidated.
* An entry with no owner and no sharers is invalidated.
* Holders are added at lookup, before any data is sent, and removed only by
  an eviction that the home has processed or by an invalidating snoop. The
  filter is therefore a superset of the CAs' lines at every moment.
* Only ``REQ_RD_SHARED``, ``REQ_RD_UNIQUE`` and an unlisted ``REQ_UPGRADE``
  allocate an entry on a miss. The new entry takes the partition recorded in
  the request's tracker at admission (see Admission rule), also when the
  request waited in a same-line chain past a change of the partition map.
  When every way of that partition's mask in the set is poisoned, the miss
  allocates nothing (see Poisoned way mask).
* The victim way is chosen by pseudo-LRU among the ways of the partition's
  way mask that are neither busy nor poisoned, and an invalid way is taken
  first. A valid victim is back-invalidated through the victim buffer.
* A way is busy while its line has an active tracker or is in the first
  three pipeline stages. A busy way is never chosen as a victim, flushed or
  evicted for an error.

Filter replacement
------------------

Each set keeps a tree of 15 age bits over its 16 ways. Node 0 is the root,
node *n* has the children 2 *n* + 1 and 2 *n* + 2, and the 16 leaves are the
ways in order, so node 0 splits ways 0 to 7 from ways 8 to 15, and the nodes
below split each half again in the same way. A node's bit is 1 when the half
with the higher way numbers is the older one, and 0 when the lower half is.
Every age bit is 0 after the initialization that follows reset.

A lookup of ``REQ_RD_SHARED``, ``REQ_RD_UNIQUE`` or ``REQ_UPGRADE`` that
proceeds and leaves the line in the filter touches the way it used, whether it
hit or took a new way. A touch sets every node on the path from the root to
that way so that it points at the half the path did not take. No other
lookup, and no replay, error eviction, sweep or flush, changes the age bits.

A miss that must evict chooses its victim among the candidate ways, which are
the ways of the partition's mask that are neither busy nor poisoned nor
holding a lost word. It starts at the root and, at every node, enters the half
that the bit names as older when that half holds a candidate, and the other
half otherwise. The leaf it reaches is the victim. An invalid candidate way is
always taken before this walk, lowest way number first. A miss with no
candidate way is replayed (see Set reservation), unless every way of the mask
is poisoned (see Poisoned way mask).

Every request on a line waits behind the older transactions on that line (see
Ordering). The state found is the state that all older transactions left.

Home actions
------------

In the table R is the requester, X the owner and "sharers" the sharer set
without R. "Every other CA" means all 16 CAs except R and X, and applies when
the entry is broadcast. A tracker's end frees it and wakes the next request on
its line. Snoops, the speculative memory read and the filter update are all
decided at lookup. Every ``REQ_RD_SHARED``, ``REQ_RD_UNIQUE``,
``REQ_UPGRADE``, ``REQ_RD_ONCE``, ``REQ_WR_PARTIAL`` and ``REQ_ATOMIC``
lookup whose line is not already in the data buffer issues a speculative
memory read before the filter state is known. It is cancelled, possibly after
its AR has been sent, when the state needs no memory data or the lookup is
replayed.

.. list-table:: Home actions by request and filter state
   :header-rows: 1
   :widths: 13 15 22 16 16 18

   * - Request
     - Filter state found
     - Snoops
     - Answer to R (state, data source)
     - Filter after lookup
     - Tracker ends at
   * - ``REQ_RD_SHARED``
     - owner X
     - ``SNP_FWD_SHARED`` to X
     - S, forwarded by X
     - R added to sharers, X stays owner (in O)
     - ``RSPI_SNP_FWD`` and ``RSPI_COMP_ACK``
   * - ``REQ_RD_SHARED``
     - sharers, no owner
     - none
     - S, memory
     - R added to sharers (broadcast stays broadcast)
     - ``RSPI_COMP_ACK``
   * - ``REQ_RD_SHARED``
     - miss
     - none
     - E, memory
     - new entry, R owner
     - ``RSPI_COMP_ACK``
   * - ``REQ_RD_SHARED``, ``REQ_RD_UNIQUE``, unlisted ``REQ_UPGRADE``
     - miss, every way of the partition's mask in the set poisoned
     - none after the sweep victim
     - I, memory
     - unchanged, nothing allocated
     - ``RSPI_COMP_ACK``
   * - ``REQ_RD_UNIQUE``
     - owner X
     - ``SNP_FWD_UNIQUE`` to X, ``SNP_INV`` to sharers (every other CA if
       broadcast)
     - M, forwarded by X, and ``RSPO_COMP`` (M) after every answer
     - R sole owner, pointer mode
     - every answer and ``RSPI_COMP_ACK``
   * - ``REQ_RD_UNIQUE``
     - sharers, no owner
     - ``SNP_INV`` to sharers (every CA but R if broadcast)
     - E, memory, sent after every answer
     - R sole owner, pointer mode
     - ``RSPI_COMP_ACK``
   * - ``REQ_RD_UNIQUE``
     - miss
     - none
     - E, memory
     - new entry, R owner
     - ``RSPI_COMP_ACK``
   * - ``REQ_UPGRADE``
     - R is owner (in O)
     - ``SNP_INV`` to sharers (every CA but R if broadcast)
     - ``RSPO_COMP`` M, no data, after every answer
     - R sole owner
     - ``RSPI_COMP_ACK``
   * - ``REQ_UPGRADE``
     - R a listed sharer, owner X
     - ``SNP_INV`` to X and the sharers
     - ``RSPO_COMP`` M, no data, after every answer
     - R sole owner
     - ``RSPI_COMP_ACK``
   * - ``REQ_UPGRADE``
     - R a listed sharer, no owner
     - ``SNP_INV`` to the sharers
     - ``RSPO_COMP`` E, no data, after every answer
     - R sole owner
     - ``RSPI_COMP_ACK``
   * - ``REQ_UPGRADE``
     - R not listed, broadcast entry with owner X
     - ``SNP_INV_HOME`` to X, ``SNP_INV`` to every other CA
     - M, X's line from home, sent after every answer
     - R sole owner, pointer mode
     - ``RSPI_COMP_ACK``
   * - ``REQ_UPGRADE``
     - R not listed otherwise (lost its copy, broadcast entry without an
       owner, or miss)
     - as ``REQ_RD_UNIQUE``
     - as ``REQ_RD_UNIQUE``, with data
     - as ``REQ_RD_UNIQUE``
     - as ``REQ_RD_UNIQUE``
   * - ``REQ_WRITE_BACK``
     - R is owner
     - none
     - ``RSPO_DBUF_GRANT``, data from R written to memory
     - owner cleared. Entry invalidated if no sharers remain.
     - AXI write response
   * - ``REQ_WRITE_BACK``
     - R not owner (stale)
     - none
     - ``RSPO_COMP_STALE``
     - unchanged
     - response sent
   * - ``REQ_EVICT``
     - R is owner (in E)
     - none
     - ``RSPO_COMP`` I
     - owner cleared. Entry invalidated if no sharers remain.
     - response sent
   * - ``REQ_EVICT``
     - R a listed sharer
     - none
     - ``RSPO_COMP`` I
     - R removed, vector released at two sharers or fewer
     - response sent
   * - ``REQ_EVICT``
     - R not listed
     - none
     - ``RSPO_COMP`` I
     - unchanged
     - response sent
   * - ``REQ_RD_ONCE``
     - owner X
     - ``SNP_FWD_ONCE`` to X
     - I, forwarded by X, X keeps its state
     - unchanged
     - ``RSPI_SNP_FWD`` and ``RSPI_COMP_ACK``
   * - ``REQ_RD_ONCE``
     - no owner, or miss
     - none
     - I, memory
     - unchanged, nothing allocated
     - ``RSPI_COMP_ACK``
   * - ``REQ_WR_FULL``
     - any
     - ``SNP_INV`` to every holder, the owner included (all 16 CAs if
       broadcast). The owner's data is dropped.
     - see I/O writes
     - entry invalidated
     - AXI write response and ``RSPO_WRITE_COMP`` sent
   * - ``REQ_WR_PARTIAL``
     - any
     - ``SNP_INV_HOME`` to X, ``SNP_INV`` to sharers (every other CA if
       broadcast)
     - see I/O writes. Merged over X's line, or over memory if no owner.
     - entry invalidated
     - AXI write response and ``RSPO_WRITE_COMP`` sent
   * - ``REQ_ATOMIC``
     - any
     - as ``REQ_WR_PARTIAL``, R included when listed
     - see Atomics. Executed on X's line, or on memory if no owner.
     - entry invalidated
     - AXI write response
   * - Victim, flush
     - (entry removed)
     - ``SNP_INV_HOME`` to X, ``SNP_INV`` to sharers, or ``SNP_INV_HOME``
       to all 16 CAs if broadcast
     - none. Dirty data (``dirty`` 1) is written to memory.
     - entry already removed
     - every answer and, if written, the AXI write response

A full-line write drops the owner's data because every byte is replaced. A
CA answers ``SNP_INV_HOME`` from E, or from the eviction buffer of a
``REQ_EVICT``, with clean data, which the home uses for a merge or an atomic
but does not write to memory on its own.

A broadcast victim can receive ``RSPI_SNP_DATA`` from several CAs. At most
one of them holds the line as its owner, and every other answers from the
eviction buffer of a ``REQ_EVICT`` that the home has already processed. Only
the owner's copy or a write-back buffer can be newer than memory, so at most
one answer has ``dirty`` 1. The home writes the line of that answer to memory
and discards clean data, whichever order the answers arrive in, and the victim
ends once every CA has answered.

A CA's snoop beats can arrive before its answer, and the home takes them while
the answer is owed. If the answer is then ``RSPI_SNP_ACK``, the beats were
unexpected. They are logged as code 14, one event a beat, with the answering
CA when the acknowledgment arrives, and they change no line. A victim keeps the first
dirty beat of each half of its line and never replaces it. A dirty beat from a
second CA waits in the DAT_IN buffer until the CA whose beat is kept has
answered. It takes the kept beat's place if that answer is ``RSPI_SNP_ACK``,
and it is dropped otherwise.

Cases worth a directed test
---------------------------

Upgrade that lost its copy
  A CA in S sends ``REQ_UPGRADE`` while an older unique request on the line
  invalidates it. The CA answers ``RSPI_SNP_ACK`` at once and holds I. When
  the upgrade is looked up, the CA is not listed, so the home treats it as a
  read unique and sends data. The same applies when the pool ran out and the
  entry went broadcast: an upgrade from a CA that only the broadcast covers
  always receives data.

Upgrade covered only by a broadcast entry with an owner
  The CA still holds S, so it cannot tell a dataless ``RSPO_COMP`` (M) from
  the completion of a forwarded read unique if the forwarded beats are still
  on their way. The home therefore never forwards to such an upgrade. It
  sends ``SNP_INV_HOME`` to the owner and ``SNP_INV`` to every other CA, then
  two DAT_OUT beats with state M from the home once every CA has answered.
  The data is the owner's line, and memory data is not used. The message model
  found this case (see Protocol Models, Counterexamples).

Stale write-back
  A CA in M or O sends ``REQ_WRITE_BACK`` and, before it is looked up, an
  older transaction takes the line with ``SNP_FWD_UNIQUE``, ``SNP_INV`` or
  ``SNP_INV_HOME``. The CA answers from its eviction buffer and ends in I.
  The write-back then finds another owner, or none, and gets
  ``RSPO_COMP_STALE``. After ``SNP_FWD_SHARED`` the CA is still the owner, so
  its write-back proceeds and writes memory.

Evict from the owner
  A CA in E sends ``REQ_EVICT``. The owner field is cleared and no data is
  written, because the line is clean. If an older ``REQ_RD_SHARED`` forwarded
  the line from the eviction buffer first, the CA is owner in O with clean
  data, and the evict still only clears the owner.

Eviction buffer in a sweep
  A CA in E sends ``REQ_EVICT``, and an older ``REQ_RD_SHARED`` of a second
  CA is forwarded from the eviction buffer, which then holds the line in O.
  The evict clears the owner, but its ``RSPO_COMP`` is still on its way when
  the second CA upgrades and writes the line. A miss in a poisoned set then
  sweeps the line. The first CA answers from its buffer with ``dirty`` 0,
  the writer answers with ``dirty`` 1, and memory ends with the writer's data
  whichever answer arrives last. The message model found this case (see
  Protocol Models, Counterexamples).

Forwarded unique grant
  The owner's data may reach the requester before the invalidations are
  acknowledged. The requester can read it, but it writes the line and sends
  ``RSPI_COMP_ACK`` only after ``RSPO_COMP`` (M), which the home sends after
  the last snoop answer of the transaction.

Broadcast entry
  A read in broadcast mode adds nobody. A unique request sends ``SNP_INV`` to
  every CA except the requester and the owner, and leaves a pointer-mode
  entry with the requester as sole owner.

Back-invalidation
  A victim is taken only from an idle line, so no tracker is active on its
  line when it is created. Requests for its line that arrive later wait until
  every snoop is answered and the dirty data has its AXI write response, and
  then miss. A lookup of the same line that is already in the first three
  pipeline stages when the victim is created, or enters the pipeline in that
  cycle, is replayed behind the victim.

Poisoned way
  A lookup that misses every other way of a set that holds a poisoned way
  cannot know where its line is. The home first sends a broadcast victim for
  the lookup's own line (``SNP_INV_HOME`` to all 16 CAs, dirty data written
  to memory), placed ahead of the request on its line. The request then
  proceeds as a true miss. This applies to every request kind, so a
  write-back that misses is answered ``RSPO_COMP_STALE`` only after its dirty
  data has been collected by the sweep.

Poisoned way mask
  A miss that allocates (``REQ_RD_SHARED``, ``REQ_RD_UNIQUE`` or an unlisted
  ``REQ_UPGRADE``) has no way to take when every way of its partition's mask
  in the set is poisoned, and only the poisoned-way clear can return such a
  way. After its sweep victim the home therefore serves it like a read once
  with no owner: two DAT_OUT beats with memory data and state I, no entry, no
  victim, no set reservation and no change of the age bits. The requester uses
  the data once, answers ``RSPI_COMP_ACK`` and holds the line in I. A CA that
  wanted to write must send a new request later. The sweep has already
  invalidated every copy and written dirty data to memory, so with no copy
  left the filter needs no entry, every later request finds a miss and memory
  data, and no request waits for software. The data is valid and the error
  that poisoned the ways was logged as code 4 when it was found, so nothing
  is logged or counted for the miss. Every other request in the set is served
  as in Poisoned way, because it allocates nothing. A write-back that misses
  gets ``RSPO_COMP_STALE`` after the sweep, an evict gets ``RSPO_COMP``, and a
  read once, an atomic and an I/O write proceed as a miss. The stash of an I/O
  write is dropped and its install lookup is cancelled, because its set holds
  a poisoned way (see Stashing writes). Once the poisoned-way clear has run,
  misses of the partition take the way again.

Flush
  The flush walker visits every set. Each flush operation moves at most one
  idle, valid, in-range way of the set into the victim buffer, and the walker
  repeats the set until no in-range way is left. A busy in-range way is
  visited again once it is idle. A line allocated in a set after the walker
  has left it is not flushed. Poisoned ways are not flushed.

Scrub
  The scrub walker reads one row at each visit, writes back single-bit
  corrections and handles double-bit errors as in the Errors section. It
  changes no entry otherwise.

Poisoned-way clear
  The clear walker visits every set once and returns each poisoned way to
  invalid. A line that a poisoned way lost may still be cached, so you must
  flush the caches first (see Errors).

I/O requests
============

An IO agent reads with ``REQ_RD_ONCE`` and writes with ``REQ_WR_FULL`` or
``REQ_WR_PARTIAL``. It never caches, so the filter never lists it.

Read once
---------

A read once returns the line as it stands after every older transaction on
the line. An owner forwards a copy and keeps its state, otherwise the home
reads memory. The data arrives with state I, and the agent answers
``RSPI_COMP_ACK``.

Writes
------

Every write names one of 32 streams in ``stream``. Stream numbers are global
to the home: writes with the same ``stream`` are ordered together whichever IO
agent sends them.

#. At admission the home sends ``RSPO_DBUF_GRANT``. The agent sends both
   DAT_IN beats (``DATI_WRITE``) at once. A full write sets every byte
   enable. A partial write sets the enables of the bytes it writes, and a
   beat may have none set.
#. At lookup the home invalidates every cached copy (see Home actions).
#. The home sends ``RSPO_ORDER_ACK`` when the write is the active
   transaction on its line and every invalidated CA has answered. From then
   on every later request for the line waits behind the write, so no agent
   can read the old data. This is what keeps a stream ordered when its
   writes go to different home slices. The agent may then send the next
   write of the stream.
#. The home merges the data, writes the line to memory and, after the AXI
   write response, sends
   ``RSPO_WRITE_COMP``. Among writes of one stream at this home,
   ``RSPO_WRITE_COMP`` is sent in stream order.

A partial write keeps the agent's bytes over the owner's line, or over the
memory line when there is no owner, whether the agent's data arrives before or
after that line. ``RSPO_WRITE_COMP`` has ``err`` set when the AXI write
response was an error, when the memory read of a partial write's line was
answered with an error, or when the merged line had an uncorrectable
data-buffer error. A full write whose
byte enables are not all set is a protocol error, and the bytes without an
enable are then written to memory as zero.

Stashing writes
---------------

A ``REQ_WR_FULL`` or ``REQ_WR_PARTIAL`` can name a target CA in its
``stash`` and ``stash_target`` fields. The home then offers the written line
to the target, and if the target takes it, the line is placed in the
target's cache in M instead of being written to memory. A consumer of a
packet or descriptor thus finds the line in its own cache. Stashing is a
hint. A stash that the home drops or the target declines, and a stash that
is cancelled, leave the write as described in Writes, and the write's
``RSPO_ORDER_ACK`` is never later because of its stash.

The write's lookup is the same as for a write without a stash. Every cached
copy is invalidated, the target's included, and the filter entry is
invalidated. The home then checks the stash. It goes ahead only if all of
the following hold, and otherwise it is dropped and counted in
``STASH_DROPPED``:

* ``STASH_CTRL.ENABLE``, as it stands at the write's lookup, is set for the
  partition that the write's tracker recorded at admission,
* the target is in that same partition, by the partition map at the write's
  lookup,
* the write's lookup found no uncorrectable error in its filter row and no
  poisoned way in its set, and the write was not replayed behind an error or
  sweep victim of its own line,
* the merged line is not flagged, that is, no memory read error and no owner
  line lost (code 13).

The last check is made once the line is merged. The others are made at the
lookup.

.. list-table:: Steps of a stash
   :header-rows: 1
   :widths: 14 50 36

   * - Step
     - Home
     - Target CA
   * - offer
     - once the write has sent ``RSPO_ORDER_ACK`` and its line is final in
       the data buffer (both agent beats taken, every invalidated CA
       answered, and for a partial write the owner's line or the memory fill
       merged), ``SNP_STASH`` to the target
       with the write's ``htid`` and line
     - answers ``RSPI_STASH_TAKE`` with a ``txn`` of its own, or
       ``RSPI_STASH_DECLINE``, with the snoop's ``htid``
   * - decline
     - the line is written to memory, then ``RSPO_WRITE_COMP`` as for a
       write without a stash. Counted in ``STASH_DECLINED``.
     - nothing more, the line stays I
   * - take
     - the write re-enters the home pipeline as an install lookup on the
       target's behalf (see below). On success, two DAT_OUT beats to the
       target with the ``txn`` of its take answer, the write's ``htid`` and
       state M. Memory is not written. Counted in ``STASH_TAKEN``.
     - waits for both beats, takes the line in M, answers
       ``RSPI_COMP_ACK`` with the ``htid``
   * - cancel
     - the install lookup found no way for the line, or a filter error. Two
       DAT_OUT beats to the target with its ``txn`` and state I, and the
       line is written to memory. Counted in ``STASH_CANCELLED``.
     - drops the beats, answers ``RSPI_COMP_ACK``, the line stays I
   * - end
     - ``RSPO_WRITE_COMP`` to the IO agent once the memory write has its
       AXI response (decline, drop, cancel) and the target has answered
       ``RSPI_COMP_ACK`` (take, cancel), in stream order. The tracker then
       ends.
     -

Each stashing write is counted exactly once, in one of the four counts.

The install lookup is a read unique miss of the target in the partition that
the write's tracker recorded, which the checks found to be the target's at
the write's lookup, with the line already in the data buffer. The write
still holds its line, so no other transaction has changed the filter entry since the
write invalidated it, and the install always misses. It allocates a
pointer-mode entry with the target as sole owner, in the ways of that
partition's mask, and it may evict a valid way of that mask that is
not busy, which becomes a victim as for any miss. It differs from an
ordinary miss in four ways:

* it never replays on busy ways. When every way of the mask is busy, or
  reserved by another lookup's set reservation, it is cancelled. A younger
  write of the same stream can hold those ways while it waits for this one,
  so waiting could never end.
* it never takes a set reservation.
* it is cancelled when its row has an uncorrectable error or its set holds a
  poisoned way, which includes a set where every way of the mask is
  poisoned. It makes no sweep victim.
* it issues no memory read.

An install that needs a victim while no victim entry can be given to the
partition is replayed when a victim ends, as for any miss. Victims never wait
for trackers, so it is always released.

A target CA obeys these rules:

#. It answers ``SNP_STASH`` without waiting for any request of its own and
   without waiting for DAT_IN credits.
#. It must decline while it has a request for the line outstanding (sent,
   retried or waiting to be resent), an eviction of the line outstanding, or
   a stash of the line taken whose beats have not both arrived. It may
   decline at any other time.
#. A take answer names a ``txn`` that the CA then treats as outstanding
   until both stash beats have arrived. It must not be the ``txn`` of any
   other transaction of the CA that is outstanding.
#. From its take answer until both beats have arrived, the CA holds the line
   in a transient state. It sends no request for the line then. The write
   holds the line, so no snoop of the line can reach it, except the
   ``SNP_STASH`` of a later write woken early after a cancel, which it
   declines.
#. After both beats it answers ``RSPI_COMP_ACK`` with their ``htid``. After
   beats with state M it holds the line in M and may write it or evict it
   like any other line.

A write that waits for its stash answer accepts only ``RSPI_STASH_TAKE`` or
``RSPI_STASH_DECLINE`` from its target. Any other response that the target
sends with the write's ``htid`` in that time (``RSPI_SNP_ACK``,
``RSPI_SNP_FWD``, ``RSPI_SNP_DATA`` or ``RSPI_COMP_ACK``) breaks the port
rules. The home logs it as code 13 and settles the stash as a decline. The
snoop unit logs ``RSPI_SNP_ACK``, ``RSPI_SNP_FWD`` and ``RSPI_SNP_DATA``
(source 5), because they answer no snoop job, and the trackers log
``RSPI_COMP_ACK`` (source 1). The wait begins when the home picks the write
for its offer, so a response that arrives before the ``SNP_STASH`` has left
also settles the stash, and the answer to that ``SNP_STASH`` is then a late
answer. The line is written to memory, ``RSPO_WRITE_COMP`` follows as for a
write without a stash, and the stash is counted in ``STASH_DECLINED``.
DAT_IN beats that the target sends with such an ``RSPI_SNP_DATA``, before or
after it, are unexpected (code 14, each beat an event) and change no line. A
response with the write's ``htid`` from an agent other than the target is
logged as code 13 and dropped, and the write goes on waiting for its target.
A stash answer that arrives once the write's stash is settled (a second take
or decline, or an answer after the write has ended) is also logged as code
13 and dropped, and changes neither the write nor the counts.

A stash field on any other request opcode, or one whose ``stash_target`` is
not a CA (16 to 31), breaks the port rules. The home logs it as code 11 with
``ERR_LOG_INFO.STASH`` set and source 1, counts it in ``ERR_COUNT6`` and in
``STASH_DROPPED``, and then runs the request as if it named no target. This
happens when the request is admitted, so a request that is retried first is
logged once, when it is resent. A ``stash_target`` is ignored when ``stash``
is 0.

If the data buffer finds an uncorrectable error while it reads a stash beat,
that beat is sent with ``err`` set, the target still takes the line in M,
and ``RSPO_WRITE_COMP`` has ``err`` set. The target holds the line as after
any read whose data carries ``err``.

Once the write's line is final, no memory fill changes it. A fill that
reaches the write's tracker after that, at the offer or after the answer, is
dropped as described in Errors, so the target or memory gets the merged line.

Stashing and ordering
~~~~~~~~~~~~~~~~~~~~~

The write holds its line from its lookup to its end, so every other request
for the line waits in the line's chain and finds the stash's outcome. This
includes the target's own requests and write-backs, which can only follow the
stash, because the target declines while it has one outstanding.

The early wake of a successor (see Requests on one line) never happens behind
a stashing partial write until its stash is declined, dropped or cancelled.
A successor behind a taken stash is woken when the write ends, and then
finds the target as owner in M.

.. list-table:: A stash and other operations
   :header-rows: 1
   :widths: 34 66

   * - Operations
     - Outcome
   * - a stashing write and any request for its line
     - the request waits for the write's end. After a take it finds the
       target as sole owner in M, after a decline, drop or cancel it finds
       the line invalid and memory written.
   * - a stashing write and a request of the target for the same line
       admitted earlier
     - the request is served first and the write then invalidates the
       target's copy. By the offer the request has completed, so the
       target may take the stash.
   * - a stashing write and the target's write-back or evict of the line
     - a write-back admitted before the write is served first. One sent
       later makes the target decline while it is outstanding.
   * - an install and a miss of another line in the same set
     - pipeline order. The install takes a way only when it is not busy,
       and is cancelled rather than waiting.
   * - an install and the victim buffer
     - the install may make a victim of a valid way of the target's
       partition, which is back-invalidated like any other victim. A stash
       never makes a victim in another partition's ways.
   * - two stashing writes of one stream
     - each is offered and installed on its own. ``RSPO_WRITE_COMP`` follows
       stream order across stashed and unstashed writes, so a taken stash
       can wait for an older write of its stream before it completes, with
       its line installed and busy.
   * - several stashes to one target
     - order is free. Each is answered and completed on its own ``txn``.
   * - a stash offer and the pool or a pool limit
     - an install never uses a pool vector.

Reset
~~~~~

A reset in mid-stash drops the stash with everything else in flight. No
answer, beat or completion is sent for it. ``STASH_CTRL`` takes its reset
value 0, so stashing is off after reset. A stashing write that arrives in the
first cycle after reset waits in the request buffer until initialization ends
(see Reset and initialization), and its stash goes ahead if software has set
``STASH_CTRL.ENABLE`` for its partition before the write's lookup.

Atomics
=======

``REQ_ATOMIC`` executes a 64-bit operation at the home on the doubleword at
``addr``. Any agent may send it. The address must be 8-byte aligned, and
16-byte aligned for ``AMO_CAS``.

.. list-table:: Atomic operand layout on DAT_IN (one beat)
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``beat``
     - ``addr[5]``
   * - ``kind``
     - ``DATI_WRITE``
   * - operand
     - bytes ``addr[4:0]`` to ``addr[4:0]`` + 7 of the beat, byte enables set
   * - ``AMO_CAS`` compare value
     - bytes ``addr[4:0]`` to ``addr[4:0]`` + 7 (the addressed doubleword)
   * - ``AMO_CAS`` swap value
     - bytes ``addr[4:0]`` + 8 to ``addr[4:0]`` + 15 (the next doubleword of
       the 16-byte pair)
   * - other bytes
     - byte enables clear

The home sends ``RSPO_DBUF_GRANT`` at admission, and the agent then sends the
single operand beat. The home invalidates every cached copy, collects the
owner's line or reads memory, and executes when every snoop is answered and
the operand has arrived. It writes the result into the line with a byte
merge, returns the old value and writes the whole line to memory. The
tracker ends at the AXI write response, or without a memory write when a
successor on the line carries its result (see Requests on one line).

The old value comes back in one DAT_OUT beat with ``beat`` equal to
``addr[5]``, ``state`` I, the old doubleword in bytes ``addr[4:0]`` to
``addr[4:0]`` + 7 and every other byte zero. ``err`` is set when the line
read from memory had an error or the data buffer found an uncorrectable
error. The DAT_OUT beat may be sent before the memory write completes. Every
later request for the line sees the new value. An operand beat whose byte
enables differ from the table is a protocol error, and the home still uses
the bytes at the addressed offset.

Twenty agents that each add one to a counter with ``AMO_CAS`` loops end at
the exact total, because every atomic on a line is executed in the line's
order (see Ordering).

Ordering
========

Requests on one line
--------------------

The home serializes every transaction on a line in the order of admission.
Each request waits until the transaction before it on the line has ended, and
then sees the state it left. Requests that are still waiting in the request
buffers, or that were retried, have no place in that order yet. Requests of
one agent and one QoS class are admitted in the order they were sent, retried
requests included. The agent resends its oldest retried request first, and
the home retries a fresh request while an older one of the same agent and
class waits to be resent (see Admission rule). Between agents, and between
the two classes of one agent, the admission order is decided by arbitration
and is free.

A successor of an atomic or of a partial write does not wait for the memory
write. It is woken as soon as the line is final in the data buffer and takes
a copy of the line from there, without a memory read. The line is final once
it is merged and every CA that the predecessor invalidated has answered.
Bytes of a partial write that the successor's agent has already sent are
kept over the copy. A
copied word with an uncorrectable data-buffer error stays uncorrectable, and
a memory read error of the predecessor's line is flagged to the successor as
well. The memory writes of such a chain are issued in chain order, each one
after the AXI write response of the one before, so the memory never holds two
writes of one line. An atomic that hands its line to a successor that writes
the line itself (an atomic or an I/O write) before its own memory write has
been issued leaves that write to the successor, because the successor's write
carries its result. Memory therefore ends with the chain's last value.

A successor woken early ends only after its predecessor has ended. Only an
atomic or a partial write hands its line on, so a request behind any other
successor waits for that successor's end and then finds every memory write of
the chain answered.

.. list-table:: Operations that meet on one line
   :header-rows: 1
   :widths: 34 66

   * - Operations
     - Outcome
   * - any two requests for one line
     - serialized in admission order, each sees the final state of the one
       before
   * - ``REQ_WRITE_BACK`` and an older invalidating or forwarding-unique
       snoop of the same CA
     - the CA answers from its eviction buffer (with data for
       ``SNP_INV_HOME``), the write-back then gets ``RSPO_COMP_STALE``
   * - ``REQ_WRITE_BACK`` and an older ``SNP_FWD_SHARED`` to the same CA
     - the CA forwards from its eviction buffer and stays owner, the
       write-back writes memory
   * - ``REQ_EVICT`` and an older snoop of the same CA
     - the CA answers from its eviction buffer, the evict gets ``RSPO_COMP``
       and changes nothing that the snoop already removed
   * - ``REQ_EVICT`` whose ``RSPO_COMP`` is still on its way and a broadcast
       victim
     - the CA answers from its eviction buffer with ``dirty`` 0, and memory
       keeps the newest write
   * - ``REQ_UPGRADE`` and an older unique request, write or atomic
     - the upgrade loses its copy and is served as a read unique with data
   * - a victim and a request of the same CA for its line
     - if the request was admitted first the line is busy and no victim is
       made. If the victim was made first the request waits for it to end and
       then misses, reading the line after the victim's write.
   * - a victim and a lookup of its line in the first three pipeline stages
       or entering the pipeline in that cycle
     - the lookup is replayed behind the victim
   * - a broadcast sweep victim (poisoned way) and its request
     - the victim runs first, the request then proceeds as a true miss
   * - two writes of one stream
     - the second is sent only after ``RSPO_ORDER_ACK`` of the first, so
       every agent sees them in stream order. ``RSPO_WRITE_COMP`` follows
       stream order at this home.
   * - writes of different streams, or a read once and a write, on one line
     - admission order
   * - a read once and stream writes to other lines
     - order is free
   * - two atomics on one line
     - admission order, the second sees the first's result
   * - an atomic or partial write and its successor
     - the successor takes the final line from the data buffer, memory
       writes stay in chain order, and an atomic followed by a writing
       successor leaves a memory write not yet issued to that successor
   * - a memory read and a memory write of one line
     - a read whose data is used is never outstanding together with a write
       of that line. A cancelled speculative read may be, and its data is
       discarded.
   * - a flush and a request on one line
     - a busy line is flushed later. A request admitted after the flush
       victim was made waits for it and then misses.

Operations that meet on a set or a resource
-------------------------------------------

.. list-table:: Operations that meet on a set or resource
   :header-rows: 1
   :widths: 24 30 46

   * - Set or resource
     - Operations
     - Outcome
   * - filter set
     - two lookups of different lines
     - pipeline order, the later one sees the earlier one's update
   * - filter set
     - a miss that needs a victim and every masked way busy
     - the lookup is replayed, and the set is reserved for the oldest such
       lookup (see Set reservation)
   * - filter set
     - a miss and a poisoned way
     - sweep victim first, then the miss
   * - filter set
     - a miss that needs a way and every masked way poisoned
     - sweep victim first, then the miss is served in I without an entry
       (see Poisoned way mask)
   * - filter set
     - flush, scrub or poisoned-way clear and requests
     - pipeline order. Maintenance never touches a busy way.
   * - tracker
     - fresh requests, no-retry requests and grants
     - admission rule below. A no-retry request is always admitted.
   * - victim entry
     - misses of several partitions needing a victim
     - each partition keeps one entry. A lookup that finds none is
       replayed when any victim ends. Order among the replayed lookups is
       free.
   * - pool vector
     - entries of several partitions needing a vector
     - pipeline order. A lookup that finds the pool empty or its partition
       at its limit makes the entry broadcast. The pipeline order of lookups
       of different lines is not visible at the port, so near a limit you
       cannot tell in advance which entry gets a vector. The snoops and
       answers of the entry's next unique request, write or victim show the
       mode it got.
   * - pool vector
     - a ``POOL_LIMIT`` write and requests in flight
     - a request in flight may get a vector under either limit (see
       Registers)
   * - write stream
     - writes of one stream
     - stream order, as above
   * - AXI ID
     - reads or writes waiting for a free ID
     - order is free. Responses of different IDs return in any order.
   * - SNP credits
     - forwarding snoops, multicast snoops and stash offers
     - forwarding snoops use their own lane and a kept credit. When both
       wait they alternate. ``SNP_STASH`` uses a pool credit and alternates
       with the multicast snoops within their turn. Invalidations of
       different partitions are sent round-robin one flit at a time.
   * - RSP_OUT and DAT_OUT credits
     - answers of different transactions
     - order is free, within the per-transaction rules of the message flows
   * - request buffer
     - requests of different agents
     - weighted round-robin between classes, round-robin among agents,
       aging across both

Set reservation
---------------

A lookup that replays because every way of its partition's mask in the set is
busy could wait without bound while new requests keep joining the chains of
those lines. The home therefore reserves the set for the oldest lookup that
replayed for that reason. Oldest means first refused: lookups are ordered by
their first replay for this reason, and a lookup keeps its place through
replays for other causes until it proceeds. The home marks one way of the
mask (the pseudo-LRU choice among the ways that are not poisoned) as
reserved. A request for the
reserved way's line that is admitted after the reservation does not join the
line's current chain. It waits behind the eviction of that line instead. When
the chain that was active at the reservation ends, the reserving lookup is
replayed, takes the reserved way as its victim and ends the reservation. The
waiting requests then miss and proceed in their own order. Other misses in
the set never take the reserved way, and a younger lookup that replays for the
same cause waits until the reservation has ended.

A lookup whose masked ways are all poisoned never replays for this cause and
never reserves. If every way of the mask has become poisoned by the time the
reserving lookup is replayed, it is served as Poisoned way mask describes,
and the reservation ends.

The home holds one reservation at a time. A lookup of another set that replays
for the same cause while it is held is replayed as before, but does not
reserve. If the reserved way has become invalid by the time the reserving
lookup takes it (an older write on the line invalidated the entry), no
eviction is needed. The waiting requests are then released once the line's
chain from before the reservation has ended.

A freed reservation goes only to the oldest waiting lookup, at its next
replay, whatever its set. A lookup that finds N lookups ahead of it, the
holder included, therefore reserves after at most N reservations have
ended. A lookup whose masked ways are all poisoned can reserve no way and
gives up its place. This order is the only bound on the wait. Each
reservation lasts until the chain that was active on its line has ended, for
which no cycle bound is given, and a request also waits for every miss ahead
of it in its own line's chain. On a mask of a few ways a request can
therefore take longer than the 2,000 cycles of the coherent-sharing figure
(Measured figures), which is measured with the reset way masks.

Admission, retry and credit grant
=================================

A request is accepted when it is admitted to a tracker. Write-backs and
evicts take a tracker like every other request.

Admission rule
--------------

Each agent belongs to one of four partitions (register ``PART_MAP``). The home
counts physical trackers. Each tracker records its agent and partition at
admission, and keeps them until it ends. A reservation made by a credit grant
counts under its agent's current partition, and the tracker on which the
request is resent records the partition at the resend. An agent takes a
tracker when one of its requests is admitted or a credit grant reserves one
for it. A tracker that ends still counts as its agent's in the next cycle, and
is freed or held for its partition at the end of that cycle.

For each partition p, let H'(p) be the number of trackers recorded under p
and reservations of agents now in p, beyond each agent's first in p, plus the
trackers held for p (see Trackers held for a partition). An agent's first
tracker therefore does not count towards a partition's minimum, and it is
exempt once in every partition under which the agent has trackers. An agent
moved to another partition can thus keep one exempt tracker in its old
partition until that tracker ends.

Let E(p) be the number of trackers held for p beyond its minimum, that is the
smaller of the trackers held for p and H'(p) - min(p), or 0 when H'(p) is at
most min(p). Let F be the number of free trackers, not counting trackers
reserved by outstanding credit grants or held for a partition, plus E(p) for
every partition. What is owed is

  owed = sum over p of max(min(p) - H'(p), 0)
  + the number of agents that hold no tracker and no reservation

where min(p) is the partition's tracker minimum (register ``TRK_MIN``). An
agent that holds a tracker in any partition is not counted in the second
term. A fresh request is admitted, and a credit grant reserves a tracker, if
F - 1 is at least the amount owed computed as if the tracker had been taken.
A tracker that lowers what is owed (the first of an agent that holds no
tracker and no reservation, or one of a partition below its minimum) is also
taken whenever F is at least 1. An agent can therefore always get one
tracker, a partition can always hold its minimum in addition to its agents'
first trackers, and no partition takes what is owed to another.

A reservation counts towards the minimum because a partition whose agents
all wait for grants would otherwise be refused every grant while free
trackers equal what is owed, and its count would fall to its agents' first
trackers. When a fresh request and a grant are taken in the same cycle, the
grant is judged first and the request against what it left. A request resent
on a reservation changes neither F nor what is owed.

A register change alters only what is owed from then on. A raised minimum or
a moved agent can leave more owed than is free, because no tracker is taken
back. Until enough trackers have ended, the second condition hands every
freed tracker to a request that lowers what is owed, in the order such
requests arrive, and the other requests wait. The rule then refuses a request
that counts towards a partition below its minimum only while F is 0. While
the home forms its counts under a new ``TRK_MIN`` or ``PART_MAP`` value, it
admits no request and gives no credit grant for four cycles (see Registers).

A fresh request of class c from an agent in partition p is also retried in
two further cases, so that freed trackers go to waiting agents first and one
agent's requests of one class keep their order:

* while another agent of partition p waits for a credit grant of class c. For
  this rule, an agent waits for a grant of class c from the second cycle
  after a retry of that class until the second cycle after the grant that
  answers its last pending retry of that class.
* while its own agent has a retried request of class c that it has not yet
  resent, from the cycle after the retry until the cycle after the resend.
  The home counts, per agent and class, the retries less the requests of
  that class admitted on a reservation, and the count never falls below 0. A
  request dropped at a full pending retry count (see Retry and grant) is not
  counted.

Trackers held for a partition
-----------------------------

A tracker that ends is held for the partition p it was recorded under,
instead of being freed, when p would be below its minimum without it, that is
when min(p) is greater than H'(p) after every other admission, grant and
return of the cycle in which it is freed or held. The home ends at most one
tracker per cycle, so no two trackers are judged in one cycle. A held tracker
counts in ``OCC_TRK`` of p and not in ``TRK_FREE``. Because it only keeps
what is already owed to p, holding it changes neither the slack of the other
partitions nor what they are owed.

While H'(p) is at most min(p), the requests of p take held trackers first,
whatever F and the amount owed are. A credit grant offered to an agent of p
takes one and becomes that agent's reservation, and a fresh request of p that
the rules above do not retry is admitted on one. When a grant in the same
cycle takes the last held tracker, the fresh request is judged under the
admission rule.

A request or grant that would be its agent's first tracker under p is the
exception, because a held tracker used as a first no longer counts towards the
minimum. It takes a free tracker when the admission rule allows it, and a held
one only when the rule refuses it. For an agent that holds no tracker and no
reservation this means a free tracker while F is at least 1, and a held one
only when F is 0.

While H'(p) is greater than min(p), the E(p) trackers held for p beyond its
minimum count in F, and a request or grant of p is judged under the admission
rule like any other. At the end of each cycle the trackers that were held
beyond a minimum at its start are returned to the free trackers, two at most,
the lowest partition first. Trackers that a partition's own admissions leave
beyond its minimum are returned from the next cycle on. Because F counts them
already, a return changes no admission. Until it is returned, a held tracker
counts in ``OCC_TRK`` of p. A tracker taken under the admission rule is a free
one, counting those returned in that cycle.

Once H'(p) has reached min(p), it therefore stays at or above it until the
minimum or the partition map changes, also while p's next requests are still
on their way to the home. The one exception is a first tracker under p taken
from the held ones because the rule refused a free one, which lowers H'(p) by
one until the next tracker of p ends and is held.

Retry and grant
---------------

A refused fresh request gets ``RSPO_RETRY`` with its ``qos``. The home counts
pending retries per agent and class and keeps, per class, two FIFOs of agent
IDs in which an agent appears at most once:

#. An agent whose pending count rises from zero joins the tail of the
   first-retry FIFO of that class.
#. After a grant, an agent that still has retries pending in that class joins
   the tail of the round-robin FIFO.
#. In each class the first-retry FIFO is served before the round-robin FIFO.
   The classes are served by weighted round-robin with the weights
   ``QOS_CTRL.WEIGHT0`` and ``WEIGHT1``.
#. A FIFO head is aged once it has been at the head for
   ``QOS_CTRL.AGING_LIMIT`` cycles, counted from 0 in its first cycle there.
   Aged heads are served before all others, in rotation over the four FIFOs
   in the order first-retry class 0, first-retry class 1, round-robin class
   0, round-robin class 1. After an aged head is served, the rotation
   continues with the FIFO after it. With ``AGING_LIMIT`` at 0 every head is
   aged as soon as it reaches the head, so the four FIFOs are served in
   rotation and the weights have no effect. A limit of 0 does not turn aging
   off.
#. A grant is given only when it can take a tracker held for the agent's
   partition (see Trackers held for a partition) or one tracker can be
   reserved for the agent under the admission rule. It is sent as
   ``RSPO_CREDIT_GRANT`` with
   the class, and at most one grant is sent per cycle. A head that cannot be
   reserved now leaves its FIFO for the tail of the round-robin FIFO of its
   class, and its class's turn ends. An agent that cannot be reserved then
   never holds back one that can, such as an agent of a partition below its
   minimum.

The agent then resends one retried request of that class with
``allow_retry`` clear. This request is always admitted, on the reserved
tracker. A request with ``allow_retry`` clear from an agent that holds no
reservation is a protocol error.

A pending count holds at most 255 retries. A fresh request that is refused
while its agent's pending count of its class is 255 is dropped instead of
retried. It gets no answer, its request credit is returned on CRD, the count
stays at 255, and the error is logged with code 11 from the retry engine
(source 2). The count is judged as it stood before the cycle in which the
request is refused, so a request refused in the cycle in which that agent's
grant of the class is taken is also dropped, and the grant leaves the count at
254. Every ``RSPO_RETRY`` is therefore answered by exactly one
``RSPO_CREDIT_GRANT``.

Grant wait
----------

The home takes an agent from a FIFO for a grant offer in every cycle in
which a FIFO holds one, and makes the offer in the next cycle. A head is aged
after ``AGING_LIMIT`` cycles at the head, and at most three other aged heads
come before it in the rotation, so it leaves its FIFO within ``AGING_LIMIT``
+ 3 cycles of reaching the head. The next agent reaches the head one cycle
later. At most 19 agents are ahead of an agent that joins a FIFO, so while
``AGING_LIMIT`` is unchanged, an agent that joins a FIFO in cycle t leaves it
by cycle t + 20 × (``AGING_LIMIT`` + 4) and is offered a grant in the next
cycle.

.. list-table:: Longest stay in a retry FIFO
   :header-rows: 1

   * - ``AGING_LIMIT``
     - Cycles
   * - 0
     - 80
   * - 128 (reset)
     - 2,640
   * - 1,023
     - 20,540

An offer is refused when no tracker is held for the agent's partition and
none can be reserved for it, and also while more than four ``RSPO_RETRY`` and
``RSPO_CREDIT_GRANT`` flits wait for RSP_OUT. A retry or grant waits from the
cycle after the one in which it is decided until the cycle before it is on
RSP_OUT, so a retry decided in the same cycle as a grant does not count
against that grant, and it is sent ahead of it. The agent of a refused offer
joins the tail of the round-robin FIFO and its wait starts again, so the
wait from retry to grant also depends on when trackers end. The fair-sharing
figure measures it under load.

The home takes no new request from the request buffers while more than six
such flits wait. In the cycle after an offer made while more than four
waited, whether or not a tracker could be given for it, the home also takes
no new request while more than four wait.

At the ports the bound reads as follows. Let T be a cycle after an agent's
``RSPO_RETRY`` of class c from which, in every cycle, a tracker is held for
the agent's partition or can be reserved for it, and no offer is made while
more than four such flits wait. While ``AGING_LIMIT`` is unchanged, the agent's
``RSPO_CREDIT_GRANT`` of class c is on RSP_OUT by cycle T + 20 ×
(``AGING_LIMIT`` + 4) + 32, provided the fabric returns RSP_OUT credits at
once. The 32 cycles cover the end of the tracker, an offer to the agent
already refused, and the flits ahead of the grant on RSP_OUT, which are at
most five retries and grants (four waiting when the grant is given and a
retry decided in the same cycle), each of which can alternate with a tracker's
response. A tracker that a message from an agent ends (see the table of home
actions) counts as ended in the cycle in which that message arrives. An
agent that holds no tracker and no reservation can always be reserved, by
the admission rule.

Errors
======

Every error in the table below is counted and written to the first-error log
(see Registers). The log keeps the first error after it was last cleared.

.. list-table:: Error events
   :header-rows: 1
   :widths: 26 42 8 14 10

   * - Event
     - Action
     - Code
     - Source
     - Interrupt
   * - filter single-bit error
     - corrected in the pipeline, the row written back
     - 1
     - 3
     - ``SF_SBE``
   * - filter double-bit error in a state word
     - the entry is made broadcast and moved to the victim buffer once the
       way is idle: ``SNP_INV_HOME`` to all 16 CAs, dirty data written to
       memory. The state word is rebuilt from the state XOR word only to
       release a full-map entry's pool vector.
     - 2
     - 3
     - ``SF_DBE``
   * - filter double-bit error in one tag word of a row, or in the row's tag
       XOR word
     - the tag word is rebuilt from the XOR word, then the entry is evicted
       as for a state-word error once the way is idle. A lost XOR word is
       recomputed from the 16 tag words when the row is next written.
     - 3
     - 3
     - ``SF_DBE``
   * - filter double-bit error in two or more tag words of a row, or in a
       tag word and the XOR word together
     - each lost way becomes poisoned, keeping the partition from its state
       word (see Poisoned way)
     - 4
     - 3
     - ``SF_DBE``
   * - pool double-bit error
     - the entry is made broadcast and the vector released
     - 5
     - 4
     - ``FMP_DBE``
   * - data buffer single-bit error
     - corrected
     - 15
     - 6
     - none
   * - data buffer double-bit error
     - outbound data flagged (``err`` in DAT_OUT or ``RSPO_WRITE_COMP``), the
       memory write proceeds
     - 6
     - 6
     - ``DBUF_DBE``
   * - AXI read response SLVERR or DECERR
     - both DAT_OUT beats of the line flagged with ``err``. A cancelled
       read's error is only logged. A burst counts as one event, however
       many of its beats carry the error.
     - 7
     - 7
     - ``AXI_ERR``
   * - AXI write response SLVERR or DECERR
     - ``RSPO_WRITE_COMP`` flagged for an I/O write, otherwise only logged
     - 8
     - 7
     - ``AXI_ERR``
   * - AXI R or B with an ID that has nothing outstanding
     - ignored
     - 9
     - 7
     - ``AXI_ERR``
   * - flit without a credit, or a credit return beyond the initial count
     - the flit or the return is dropped
     - 10
     - 0 for a REQ or DAT_IN flit, 1 for an RSP_OUT or DAT_OUT credit
       return, 5 for an SNP credit return
     - ``PROTOCOL``
   * - REQ with a reserved opcode or atomic operation, from the wrong kind
       of agent, or with a misaligned address
     - dropped, the request credit returned on CRD, no answer
     - 11
     - 0
     - ``PROTOCOL``
   * - REQ with ``stash`` set on an opcode other than ``REQ_WR_FULL`` and
       ``REQ_WR_PARTIAL``, or with a ``stash_target`` that is not a CA
     - the request runs as if it named no target, and ``STASH_DROPPED``
       counts it. The log entry has ``ERR_LOG_INFO.STASH`` set.
     - 11
     - 1
     - ``PROTOCOL``
   * - fresh REQ refused while its agent's pending retry count of its class
       is 255
     - dropped, the request credit returned on CRD, no answer
     - 11
     - 2
     - ``PROTOCOL``
   * - REQ with ``allow_retry`` clear from an agent with no reservation
     - dropped, the request credit returned, no answer
     - 12
     - 1
     - ``PROTOCOL``
   * - unexpected RSP_IN (reserved opcode, no snoop or completion waiting
       for it, ``RSPI_SNP_ACK`` to a forwarding snoop, a stash answer for
       which no stash offer waits, a response to a stash offer other than a
       take or decline)
     - dropped, the credit returned. After an acknowledgment of a forwarding
       snoop the requester's transaction cannot complete. A wrong response
       from the target of a stash offer settles the stash as a decline (see
       Stashing writes).
     - 13
     - 0 for a reserved opcode, 1 for ``RSPI_COMP_ACK`` or a stash
       answer, 5 for a snoop answer
     - ``PROTOCOL``
   * - ``RSPI_SNP_ACK`` from the owner to a request's ``SNP_INV_HOME``
     - taken as the answer, and the owner's line is lost. A partial write
       writes memory and gets ``RSPO_WRITE_COMP`` with ``err``, an atomic
       executes and returns its DAT_OUT beat with ``err``, and an upgrade
       gets both DAT_OUT beats with ``err``. Bytes that the requester did not
       send read as zero (see Agent rules).
     - 13
     - 5
     - ``PROTOCOL``
   * - memory fill that reaches its tracker after the line is final (the
       owner's line, the memory fill or a predecessor's line merged, or a
       stash taken), or while the tracker awaits no fill
     - dropped. Its beats change no byte of the line in the data buffer, and
       the transaction goes on as if the fill had not come. It is an event
       inside the tracker and is logged with no flit.
     - 13
     - 1
     - ``PROTOCOL``
   * - unexpected DAT_IN (no grant or ``RSPI_SNP_DATA`` for it, a beat sent
       twice, wrong ``kind``), byte enables that break the rules of a full
       write or an atomic
     - an unexpected beat is dropped and its credit returned. It changes
       no line and no atomic operand, also when its tracker is active. A
       beat with wrong byte enables is used as described in I/O requests
       and Atomics.
     - 14
     - 0 for an ``htid`` that names no tracker or victim entry, 1 for a
       write beat to a tracker and for wrong byte enables, 5 for a snoop
       beat or any beat to a victim entry
     - ``PROTOCOL``

A double-bit error in the way of the lookup's own line is handled by that
lookup. The home creates the victim for the line ahead of the request on the
line, the request is replayed and then proceeds as a miss. A double-bit error
in any other busy way is left until that way is idle. Scrub finds errors in
rows that no request reads.

Each filter row stores the XOR of the data bits of its 16 tag words, with its
own check bits, and every row write recomputes it. When exactly one tag word
of a row cannot be corrected, the lookup rebuilds it as the XOR of the stored
XOR word and the other 15 corrected tag words, before the tag compare. A
request that follows on the same line therefore still finds its entry, and
the rebuilt entry is then evicted so that the line is invalidated everywhere
and dirty data is written back. Only when the rebuild is impossible does the
way become poisoned. A poisoned line can stay in a cache until a miss in that
set sweeps it, so software must flush the caches before it clears poisoned
ways with the ``POISON_CLEAR`` command. Until then, a partition whose masked
ways in a set are all poisoned has its misses there served in I without an
entry (see Poisoned way mask).

When the tag XOR word alone is lost and every tag word of the row can be
corrected, no way of the row is in error. The error is logged as code 3 with
``WAY`` 0 and ``ERR_LOG_LINE`` zero, and ``SET`` names the row. The next write
of the row recomputes the XOR word from the corrected tag words. A lookup
that proceeds writes its row, and the scrub writes back every row in which it
finds a lost XOR word, so one scrub pass logs the error once and the next
pass finds the row clean. Until the row is written, each read of it logs the
error again, and a tag word lost in that row becomes poisoned instead of
being rebuilt. An error in an XOR word that is corrected (code 1) is logged
with ``WAY`` 0 and ``ERR_LOG_LINE`` zero in the same way, unless a way of the
row has an error too.

A second XOR word covers the 16 state words of the row in the same way. When
exactly one state word of a row is lost, the pool index of a full-map entry
is rebuilt from it, and the vector is released when the entry is evicted.
With two lost state words in one row the index cannot be rebuilt, so that
vector stays allocated until reset, and the state XOR word is written
uncorrectable until the row holds no such word.

A lost state XOR word alone is recomputed by the next write of its row, and
the scrub writes the row back as for the tag XOR word. No error code names
this event, so it is neither counted nor logged.

Reset and initialization
========================

Reset is synchronous and active low. The home has one clock domain, so a reset
always resets the whole home. While ``rst_n`` is low, from the cycle in which
it falls:

* every valid output (``snp_valid``, ``rsp_out_valid``, ``dat_out_valid``,
  ``crd_valid``, ``axi_arvalid``, ``axi_awvalid``, ``axi_wvalid``) and every
  credit return is low,
* no port accepts a transfer: ``axi_rready``, ``axi_bready`` and
  ``apb_pready`` are low, and inbound flits are ignored,
* trackers, victim entries, request and data buffers, AXI ID tables, retry
  FIFOs, stream tables and credit counters are emptied, the home's outbound
  credit counters are set to their initial values, and the registers take
  their reset values,
* the filter and pool RAMs keep their contents, which are not trusted.

A reset discards every line the home tracks, so you must reset the agents'
caches and the memory model's AXI state together with the home. A reset in
mid-traffic drops every transaction in flight without an answer.

In the first cycle after reset ends, a flit on any inbound channel, an AXI
response handshake and an APB setup or access cycle are all legal. Inbound
flits go into the request buffers and inbound buffers. The home holds
``axi_rready`` and ``axi_bready`` high in that cycle, so it takes an R beat or
a B response offered then (which has no outstanding ID and is logged as
code 9). An APB access phase in that cycle, including one held through the
reset, counts as its first access cycle, so the access completes in the next
cycle. A write whose completing cycle falls in reset changes nothing, and
an access that the master holds through the reset is decided again after
it.

After reset the init walkers write every filter row empty and fill the pool
free list. The four filter banks are written in parallel, one row per cycle,
which takes 512 cycles for 512 rows per bank. The free list takes 1,024
cycles for 1,024 entries. The pipeline input is held until both have
finished, so requests wait in the request buffers, and the first request
enters the pipeline no later than 1,040 cycles after reset ends.
``STATUS.INIT_DONE`` shows the end of initialization.

AXI4 master
===========

.. list-table:: AXI4 use
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - IDs
     - ``axi_arid`` 0 to 63 and ``axi_awid`` 0 to 63. An ID is in use from its
       address handshake to its last R beat or its B response. At most one
       transaction per ID is outstanding.
   * - address
     - line address followed by six zero bits (64-byte aligned)
   * - burst
     - ``len`` 1 (two beats), ``size`` 5 (32 bytes), ``burst`` INCR (2'b01)
   * - cache
     - 4'b0011 (normal, non-cacheable, bufferable) on AR and AW
   * - prot
     - 3'b000 on AR and AW
   * - write data
     - a full line, ``axi_wstrb`` all ones, ``axi_wlast`` on the second beat.
       W bursts follow AW order and never run ahead of their AW.
   * - read data
     - beats of one ID arrive in order. Reads of different IDs may return in
       any order.
   * - ready
     - the home may hold ``axi_rready`` and ``axi_bready`` low for a while,
       but never waits for an AR, AW or W handshake before accepting R or B
   * - responses
     - OKAY and EXOKAY are success. SLVERR and DECERR are logged as in
       Errors.
   * - lines
     - no two writes of one line are outstanding at once, and a read whose
       data is used is never outstanding together with a write of its line

Registers
=========

The APB4 slave has a 12-bit address and 32-bit registers. Every access takes
exactly one wait state. ``apb_pready`` is low in the first cycle of the access
phase and high in the second, in which the access completes. The slave decides
the access in the first cycle: it samples the read data and decides whether
the access is refused, and ``apb_prdata`` and ``apb_pslverr`` come from registers
in the completing cycle. A write takes effect in the completing cycle, so it
is seen by the next access and by the units from the following cycle.
``apb_pprot`` is ignored.

A write must set all four ``apb_pstrb`` bits. PSLVERR is returned for an
unmapped address, a write to a read-only register, a write with other strobes,
and the refused writes named below. A refused write changes nothing. Reads
of write-only registers and of unused bits return zero. ``irq`` is high while
any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``.

.. list-table:: APB timing
   :header-rows: 1
   :widths: 22 26 26 26

   * - Cycle
     - ``apb_psel``, ``apb_penable``
     - ``apb_pready``
     - Slave action
   * - setup
     - 1, 0
     - 0
     - none
   * - first access cycle
     - 1, 1
     - 0
     - reads the register, decides PSLVERR
   * - completing cycle
     - 1, 1
     - 1
     - drives ``apb_prdata`` and ``apb_pslverr``, performs the write

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``STATUS``
     - RO
     - 0x0010_8000
     - status fields below
   * - 0x004
     - ``IRQ_STATUS``
     - W1C
     - 0x0000_0000
     - interrupt events, write 1 to clear
   * - 0x008
     - ``IRQ_ENABLE``
     - RW
     - 0x0000_003A
     - interrupt enables, same bits as ``IRQ_STATUS``
   * - 0x00C
     - ``ERR_CTRL``
     - WO
     - none
     - ``CLEAR_LOG`` [0] clears the first-error log, ``CLEAR_COUNTS`` [1]
       clears every error count
   * - 0x010
     - ``ERR_LOG_INFO``
     - RO
     - 0x0000_0000
     - ``CODE`` [3:0], ``AGENT`` [8:4], ``WAY`` [12:9], ``SET`` [23:13],
       ``SOURCE`` [26:24], ``STASH`` [27], ``OVERFLOW`` [30], ``VALID`` [31]
   * - 0x014
     - ``ERR_LOG_LINE_LO``
     - RO
     - 0x0000_0000
     - line address [31:0] of the logged error
   * - 0x018
     - ``ERR_LOG_LINE_HI``
     - RO
     - 0x0000_0000
     - ``LINE_HI`` [9:0], line address [41:32]
   * - 0x020 + 4 *n*
     - ``ERR_COUNT``\ *n* (*n* = 0 to 6)
     - RO
     - 0x0000_0000
     - saturating 32-bit count of error class *n*
   * - 0x03C
     - ``POISON_COUNT``
     - RO
     - 0x0000_0000
     - ``COUNT`` [15:0], poisoned ways written back to the filter
   * - 0x040
     - ``PART_MAP0``
     - RW
     - 0x0000_0000
     - partition of agent *a* (0 to 15) in bits [2\ *a*\ +1 : 2\ *a*]
   * - 0x044
     - ``PART_MAP1``
     - RW
     - 0x0000_0000
     - partition of agent 16 + *a* (*a* = 0 to 3) in bits
       [2\ *a*\ +1 : 2\ *a*]
   * - 0x048
     - ``QOS_CTRL``
     - RW
     - 0x0080_0011
     - ``WEIGHT0`` [3:0], ``WEIGHT1`` [7:4], ``AGING_LIMIT`` [25:16] in
       cycles. At 0 every retry FIFO head is aged at once (see Retry and
       grant). A zero weight is refused.
   * - 0x050 + 4 *p*
     - ``TRK_MIN``\ *p* (*p* = 0 to 3)
     - RW
     - 0x0000_0000
     - ``MIN`` [7:0], tracker minimum of partition *p*. Refused if the four
       minimums would add up to more than 108 (``TRACKERS`` less 20 agent
       reserves, so 12 at 32 trackers).
   * - 0x060 + 4 *p*
     - ``WAY_MASK``\ *p*
     - RW
     - 0x0000_FFFF
     - ``MASK`` [15:0], ways partition *p* may allocate. Zero is refused.
   * - 0x070 + 4 *p*
     - ``POOL_LIMIT``\ *p*
     - RW
     - 0x0000_0400
     - ``LIMIT`` [10:0], pool vectors partition *p* may hold. Resets to
       ``POOL_VECTORS``, and values above ``POOL_VECTORS`` act as
       ``POOL_VECTORS``. Requests in flight may use the old value, as
       described after the register tables.
   * - 0x080
     - ``FLUSH_BASE_LO``
     - RW
     - 0x0000_0000
     - first line address of the flush range, bits [31:0]
   * - 0x084
     - ``FLUSH_BASE_HI``
     - RW
     - 0x0000_0000
     - ``BASE_HI`` [9:0], bits [41:32]
   * - 0x088
     - ``FLUSH_LIMIT_LO``
     - RW
     - 0x0000_0000
     - last line address of the flush range (inclusive), bits [31:0]
   * - 0x08C
     - ``FLUSH_LIMIT_HI``
     - RW
     - 0x0000_0000
     - ``LIMIT_HI`` [9:0], bits [41:32]
   * - 0x090
     - ``FLUSH_CTRL``
     - WO
     - none
     - ``START`` [0] starts a flush of the range
   * - 0x094
     - ``SCRUB_CTRL``
     - RW
     - 0x0100_0000
     - ``ENABLE`` [0], ``INTERVAL`` [31:16], cycles between row visits
   * - 0x098
     - ``POISON_CLEAR``
     - WO
     - none
     - ``START`` [0] makes every poisoned way invalid
   * - 0x0A0
     - ``STASH_CTRL``
     - RW
     - 0x0000_0000
     - ``ENABLE`` [3:0], bit *p* lets IO agents of partition *p* stash.
       ``CLEAR_COUNTS`` [31] is write-only, reads 0 and clears the four
       stash counts when written with 1.
   * - 0x0A4
     - ``STASH_TAKEN``
     - RO
     - 0x0000_0000
     - saturating 32-bit count of stashes installed in their target
   * - 0x0A8
     - ``STASH_DECLINED``
     - RO
     - 0x0000_0000
     - saturating 32-bit count of stashes declined by their target
   * - 0x0AC
     - ``STASH_DROPPED``
     - RO
     - 0x0000_0000
     - saturating 32-bit count of stashes dropped by the home's checks,
       and of refused stash fields (code 11 with ``STASH``)
   * - 0x0B0
     - ``STASH_CANCELLED``
     - RO
     - 0x0000_0000
     - saturating 32-bit count of stashes cancelled at the install lookup
   * - 0x100 + 16 *p*
     - ``OCC_TRK``\ *p*
     - RO
     - 0x0000_0000
     - ``COUNT`` [7:0], trackers held or reserved by partition *p*, and
       trackers held for it after their end. A tracker counts from the
       credit grant that reserves it, or from its admission, to its end. A
       reservation counts under its agent's current partition. A read
       returns the count as it stood three cycles before the first access
       cycle, taken in the same cycle as ``STATUS.TRK_FREE``.
   * - 0x104 + 16 *p*
     - ``OCC_SF``\ *p*
     - RO
     - 0x0000_0000
     - ``COUNT`` [15:0], valid filter entries of partition *p*, poisoned
       ways included
   * - 0x108 + 16 *p*
     - ``OCC_POOL``\ *p*
     - RO
     - 0x0000_0000
     - ``COUNT`` [10:0], pool vectors held by partition *p*

Writes to the flush range registers, ``FLUSH_CTRL`` or ``POISON_CLEAR``
are refused when a flush or a poisoned-way clear is running in the first
access cycle, even if it ends in the completing cycle.

.. list-table:: ``STATUS`` fields
   :header-rows: 1
   :widths: 22 12 12 54

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``INIT_DONE``
     - [0]
     - 0
     - the init walkers have finished
   * - ``FLUSH_BUSY``
     - [1]
     - 0
     - a flush is running
   * - ``SCRUB_BUSY``
     - [2]
     - 0
     - ``SCRUB_CTRL.ENABLE`` is set and initialization has finished
   * - ``POISON_CLEAR_BUSY``
     - [3]
     - 0
     - a poisoned-way clear is running
   * - ``TRK_FREE``
     - [15:8]
     - 128
     - trackers that hold no transaction, are not reserved by a credit
       grant and are not held for a partition, so ``TRK_FREE`` and the four
       ``OCC_TRK`` counts add up to ``TRACKERS``, its reset value. A read returns the count as it
       stood three cycles before the first access cycle.
   * - ``VIC_FREE``
     - [20:16]
     - 16
     - victim entries that hold no victim. Resets to ``VICTIMS``.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE`` bits
   :header-rows: 1
   :widths: 22 12 12 54

   * - Bit
     - Position
     - Enable at reset
     - Set when
   * - ``SF_SBE``
     - [0]
     - 0
     - a filter single-bit error was corrected
   * - ``SF_DBE``
     - [1]
     - 1
     - a filter double-bit error was found (codes 2 to 4)
   * - ``FMP_DBE``
     - [2]
     - 0
     - a pool double-bit error was found
   * - ``DBUF_DBE``
     - [3]
     - 1
     - a data buffer double-bit error was found
   * - ``AXI_ERR``
     - [4]
     - 1
     - an AXI error or unexpected response (codes 7 to 9)
   * - ``PROTOCOL``
     - [5]
     - 1
     - a protocol error (codes 10 to 14)
   * - ``FLUSH_DONE``
     - [6]
     - 0
     - a flush has finished
   * - ``POISON_CLEAR_DONE``
     - [7]
     - 0
     - a poisoned-way clear has finished

.. list-table:: Error count classes
   :header-rows: 1
   :widths: 12 30 58

   * - *n*
     - Class
     - Codes counted
   * - 0
     - filter single-bit
     - 1
   * - 1
     - filter double-bit
     - 2, 3, 4
   * - 2
     - pool double-bit
     - 5
   * - 3
     - data buffer single-bit
     - 15
   * - 4
     - data buffer double-bit
     - 6
   * - 5
     - AXI
     - 7, 8, 9
   * - 6
     - protocol
     - 10 to 14

``ERR_LOG_INFO.SOURCE`` names the unit that reported the logged error, as in
the table below. ``AGENT`` names the agent whose flit caused a protocol error
(codes 10 to 14), except for an event inside a tracker or a snoop job
(code 13 or 11 from the tracker with no flit, code 13 from a snoop job
conflict), where it is zero. ``SET`` and ``WAY`` name the filter location of
codes 1 to 4, the lowest way of the row with an error. ``ERR_LOG_LINE``
holds the line of that way for codes 1 to 3, the line of the failed AXI
burst for codes 7 and 8 reported by the memory master (``SOURCE`` 7), the line
of the request for an error caused by a REQ flit (codes 10 to 12), and zero
for every other code.

``STASH`` is set only for code 11 from a refused stash field (see Errors),
so code 11 with ``STASH`` clear keeps its meaning of a dropped request.

Codes 13 and 14 therefore name only the agent. An RSP_IN or DAT_IN flit
carries no address, and when the flit is unexpected, the tracker or victim
that its ``htid`` names may hold another line or none. The pool (code 5) and
the data buffer (codes 6 and 15) find their errors in a vector or a tracker's
line slot, which they address by number, so these codes log no line, set or
way.

The counts take every event, so events of one unit in one cycle are each
counted. The stash counts in ``STASH_TAKEN`` to ``STASH_CANCELLED`` follow
each outcome within four cycles, and ``ERR_CTRL.CLEAR_COUNTS`` does not
clear them. The log keeps one of them, the event of the lowest source and, within
a source, its lowest event. Events that reach the log in different cycles are
kept first come, so which of the events caused by one cycle's flits is kept is
free. ``OVERFLOW`` is set when an error arrives that the
log does not keep, either while the log holds one or together with the error
that it takes. Clearing the log clears ``OVERFLOW`` too.

.. list-table:: Error sources
   :header-rows: 1
   :widths: 12 30 58

   * - ``SOURCE``
     - Unit
     - Codes
   * - 0
     - ingress
     - 10, 11, 13, 14
   * - 1
     - trackers, I/O writes and atomics
     - 10, 11, 12, 13, 14
   * - 2
     - retry engine (pending retry count full)
     - 11
   * - 3
     - filter rows
     - 1, 2, 3, 4
   * - 4
     - full-map pool
     - 5
   * - 5
     - snoops and victims
     - 10, 13, 14
   * - 6
     - data buffer
     - 6, 15
   * - 7
     - memory master
     - 7, 8, 9

The status and occupancy counts follow each change within four cycles.
``OCC_SF`` changes when the filter row is written, so an entry counts from its
install until its eviction, invalidation or flush. A poisoned way stays in the
count of the partition it keeps until the poisoned-way clear returns it to
invalid.

``OCC_POOL`` counts vectors by the partition of the entry that holds them. A
vector counts from the lookup that makes its entry full map until the lookup,
flush or error eviction that returns it to the pool, so at rest the count
equals the partition's full-map entries. The only exception is a vector whose
index was lost with two state words of one row, which stays counted until
reset (see Errors). Near an empty pool or a pool limit the pipeline order
decides which entries got a vector, so you can predict the count at rest only
once the next unique request, write or victim of each line decided there has
shown its mode.

A change of the partition map applies from the next admission, and to the
stash target check of the next lookup. Each tracker keeps the partition
recorded at its admission, and each filter entry the partition of the
request that installed it, so occupancy counts follow the recorded
partition.

A write to ``TRK_MIN``, ``WAY_MASK`` or ``POOL_LIMIT`` can meet requests that
are already on their way. Let T be the completing cycle of the write, in
which ``apb_psel``, ``apb_penable``, ``apb_pwrite`` and ``apb_pready`` are
high. The new value
applies to every request that arrives on the REQ channel in cycle T + 4 or
later. A request whose first snoop or answer leaves in cycle T or earlier was
decided under the old value. Any other request that arrived before cycle T + 4
is in flight, and the home may decide its admission, victim way or pool vector
under either the old or the new value. For a pool vector you can tell which
from the snoops and answers of the line's next unique request, write or
victim, as near a pool limit.

A write that changes ``TRK_MIN`` or ``PART_MAP`` also pauses admission in
cycles T + 1 to T + 4. The home admits no request and gives no credit grant in
those cycles, while it forms its tracker counts under the new value. At most
one request moves from the request buffers to the pipeline input in them, with
its CRD pulse, and waits there. Other requests wait in the request buffers, so
none is refused or lost.

For a ``PART_MAP`` write, a request whose first snoop or answer leaves in
cycle T or earlier was admitted under the old map, and one that arrives on
the REQ channel in cycle T + 4 or later is admitted under the new map. A
request that arrived before cycle T + 4 and whose first snoop or answer
leaves later may have been admitted under either.

Maintenance
-----------

Flush, scrub and the poisoned-way clear are run by one walker that sends
maintenance operations through the home pipeline, one set per operation and
one operation at a time. An operation takes a pipeline slot that no request
uses. When it has waited 63 cycles for one, the pipeline refuses requests for
one cycle and the operation takes that slot, so maintenance makes progress
under any load and requests lose at most one slot in 64. An operation changes
only the ways named below, and it never touches a busy way.

Every operation first handles a lost word in an idle way of its set as a
lookup does (see Errors): the entry is evicted and the set is visited again.

.. list-table:: Maintenance operations
   :header-rows: 1
   :widths: 16 44 40

   * - Operation
     - Action on its set
     - Next set
   * - flush
     - the lowest idle, valid, in-range way that is not poisoned becomes a
       victim (see Home actions, Victim, flush). Its entry is freed and its
       pool vector released. When every victim entry of its partition is
       taken, nothing is changed.
     - when no valid in-range way is left in the set, busy or idle
   * - scrub
     - the row is written back when a single-bit error was corrected, a way
       was newly poisoned or an XOR word was lost
     - always
   * - poisoned-way clear
     - every poisoned way becomes invalid
     - always

A flush runs from set 0 to the last set. ``FLUSH_BASE`` and ``FLUSH_LIMIT``
are read throughout, which is why writes to them are refused while a flush
runs. A base above the limit flushes nothing, but the walker still visits
every set. When the last set is done, ``FLUSH_BUSY`` falls and
``IRQ_STATUS.FLUSH_DONE`` is set. A flush victim is released like any other,
so the flushed lines are out of every cache and their dirty data is in memory
once ``VIC_FREE`` is back at 16 after ``FLUSH_BUSY`` has fallen.

The poisoned-way clear runs in the same way and sets
``IRQ_STATUS.POISON_CLEAR_DONE`` at its end. A flush and a clear never run
together, and a running flush or clear goes first when scrub is due.

While ``SCRUB_CTRL.ENABLE`` is set, a scrub operation becomes due
``INTERVAL`` cycles after the previous one finished (every cycle for an
interval of zero or one), and scrub visits the sets in order, wrapping from
the last to set 0. Clearing ``ENABLE`` stops it after the operation in
flight, and setting it again continues the walk where it stopped. Scrub starts once
initialization has finished.

Measured figures
================

Every top-level figure is measured by ``make test`` and printed with its
target. The protocol models run with ``make model``, and the clock is checked
by ``make synth`` and ``make pnr``.

.. list-table:: Figures
   :header-rows: 1
   :widths: 18 32 38 12

   * - Use case
     - Target
     - How it is measured
     - Make target
   * - coherent sharing
     - zero data mismatches over 200,000 transactions, at most one CA in M
       or E and at most one in O, filter a superset, every request done
       within 2,000 cycles
     - random traffic from all 20 agents on fixed seeds over a small address
       pool. The scoreboard checks every read against the per-line write
       order. Checkers run every cycle. Latency runs from the REQ flit to the
       requester's last message, retries included.
     - ``make test``
   * - fair sharing
     - victim p99 wait from retry to grant at most 256 cycles, and each of 16
       streaming agents within 10% of one sixteenth of accepted requests over
       100,000 cycles
     - at the reset configuration, with every agent in class 0. Each
       saturating CA writes and reads 16 hot lines from 20 threads, so that
       requests wait in same-line chains, the trackers fill and fresh
       requests are retried. The victim sends a fresh request with a 5%
       chance in each of 30,000 cycles and must be retried and granted at
       least 200 times. The wait runs from ``RSPO_RETRY`` to the next
       ``RSPO_CREDIT_GRANT`` to the victim. Every admitted request counts as
       accepted, fresh or resent.
     - ``make test`` (the wait, and the shares over a 40,000-cycle window),
       ``make scale`` (the shares over 100,000 cycles)
   * - isolation
     - zero back-invalidations of partition A's lines while B streams four
       times its way capacity, A's trackers never below its minimum
     - victim snoops (``htid`` 128 to 143) are matched to the lines A
       allocated. ``OCC_TRK0`` (trackers held or reserved) is read back to
       back, and every read taken while A has a retried request waiting is
       a sample.
     - ``make test``
   * - throughput
     - filter-hit reads without snoop accepted at one per cycle for any
       sequence of lines, including lines whose sets share a filter bank,
       random memory reads at 0.45 lines per cycle or more however many
       reads the agents keep outstanding, forwarding snoop within 8 cycles
       of acceptance
     - admissions per cycle over a window, DAT_OUT lines per cycle, and the
       cycles from admission to ``snp_valid``. With the ingress idle,
       admission is two cycles after the REQ flit, so the snoop must be on
       the port within 10 cycles of the flit. For the memory read rate the
       memory model answers 120 cycles after the AR, drops ARREADY, AWREADY
       and WREADY on 20% of cycles at random, and returns R beats without
       gaps, because a memory that withholds R on a fifth of the cycles
       cannot supply more than 0.4 lines per cycle. The read rate is also
       measured with more reads outstanding than trackers, where nearly
       every fresh read is retried and resent on a credit grant, both with
       agents that send a resent read behind their new ones and with agents
       that send it ahead of them.
     - ``make test``
   * - I/O ordering and atomics
     - agents never see a stream's writes out of order, 20 agents
       incrementing one counter by compare-and-swap end at the exact total
     - the scoreboard checks every read against stream order, and the final
       counter value is read back
     - ``make test``
   * - filter errors
     - single-bit errors corrected, a double-bit error makes the entry
       broadcast, invalidates the line everywhere, writes back dirty data and
       logs the event
     - errors forced into the filter RAM model, followed by traffic to the
       line and checks of the snoops, memory and log
     - ``make test``
   * - protocol
     - no deadlock, single writer or multiple readers, data and order held
     - message model and pipeline model in Murphi
     - ``make model``
   * - clock
     - 360 MHz at the slow corner on ASAP7
     - synthesis and layout timing
     - ``make synth``, ``make pnr``

Testbench access
================

The filter RAM is not visible at the ports, but a testbench can force errors
into its simulation model and read it back for the superset check. Set *s*
lives in bank *s* mod 4 at row *s* / 4 of the array
``u_sf.g_bank[b].u_bank.u_ram.g_flops.memory`` below ``shn_top``. Each row
word holds, from bit 0 upwards, 16 ways of 66 bits, then 15 PLRU bits at bit
1,056 and the 41-bit tag XOR codeword at bit 1,071. Way *w* occupies bits
66 *w* to 66 *w* + 65: the 25-bit state codeword first, then the 41-bit tag
codeword. Within a codeword, bit 0 is the overall parity and bit *p* is
Hamming position *p*, so the data bits sit at the positions that are not
powers of two, lowest data bit first. The data fields follow the filter entry
layout of ``shn_pkg`` (``sf_tag_t`` and ``sf_state_t``, most significant
field first). The 25-bit state XOR codeword follows at bit 1,112. A flipped bit
takes effect the next time a lookup reads the row. The layout above is for the
default of 2,048 sets.

The pool RAM is the array ``u_fmp.u_vectors.g_flops.memory``. Word *i* holds
vector *i* as a 22-bit codeword in the codeword layout above, and data bit *c*
of the vector names CA *c*. A full-map entry keeps the index of its vector in
the low 10 bits of the ``payload`` field of its state word, so you find the
vector of a line through its filter entry. A flipped bit takes effect the next
time a lookup of a full-map entry reads the vector.

The data buffer holds one line for each tracker, and the line of a transaction
is the one numbered by its ``htid``. Beat *b* of line *t* is word *t* of the
array ``u_dbuf.g_bank[b].u_ram.g_flops.memory``. That word holds four 72-bit
codewords in the codeword layout above, codeword *k* at bits 72 *k* to
72 *k* + 71, and codeword *k* protects bytes 8 *k* to 8 *k* + 7 of the beat,
lowest byte in the lowest data bits. Bits 288 to 319 hold the beat's byte
mask, bit 288 + *i* for byte *i*, without check bits. A flipped bit takes
effect the next time the buffer reads the word, for an outbound beat, a memory
write or a merge. A write of the whole beat replaces it.

A byte of a line that, since the line's tracker was admitted, was neither
written by the agent nor filled from memory, a snoop or a predecessor's line
reads as zero. A codeword none of whose bytes was written that way reports no
error when it is read for an outbound beat, a memory write, a merge or an
atomic.

These arrays, like the filter array, exist in simulation builds only. With
``SHN_ASAP7`` defined the RAM wrapper maps them to RAM macros, which have no
such array.

Current release
===============

This is release 1.0 with cache stashing of I/O writes added (see Stashing
writes). Its known issues, including what of stashing has been tested, are
listed in the README. The release does not have a second-socket port,
broadcast TLB-maintenance messages, a home-side victim data array or a
persistent-memory flush, and this specification does not define them.
