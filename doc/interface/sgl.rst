SGL data pointers
-----------------

Read, Write and Dataset Management may describe their data with a scatter
gather list instead of PRPs. A command with PSDT 01b or 10b uses an SGL, and
its DPTR (SQE bytes 24 to 39) is then SGL1, the first descriptor. PSDT 01b
and 10b are treated alike, and MPTR is ignored as it is for a PRP command.
Admin commands, and with them every firmware transfer, use PRPs only. Flush
and Write Zeroes move no data and ignore PSDT 01b and 10b.

Firmware reads the value to put in the SGLS field of Identify Controller
from the SGL_SUPPORT register (0x0004_0002). Bits [1:0] = 10b say that SGLs
are supported with dword alignment and granularity, and bit 18 says that an
SGL may describe more data than the command moves.

Descriptors
~~~~~~~~~~~

Every descriptor is 16 bytes, little-endian: the address in bytes 0 to 7,
the length in bytes 8 to 11, and the identifier in byte 15, with the type in
bits [7:4] and the subtype in bits [3:0]. Bytes 12 to 14 are ignored.

=====  ===============  ===================================================
Type   Descriptor       Meaning
=====  ===============  ===================================================
0h     Data Block       ``length`` bytes of data at ``address``
2h     Segment          The next segment, ``length / 16`` descriptors at
                        ``address``. Its last descriptor may be a Segment
                        or Last Segment descriptor.
3h     Last Segment     The final segment, which holds data blocks only
=====  ===============  ===================================================

Every supported descriptor has subtype 0h (address). Bit Bucket, Keyed Data
Block, Transport Data Block and the offset subtypes are not supported.

The walk starts at SGL1. When SGL1 is a Data Block descriptor, it is the
whole list. When it is a Segment or Last Segment descriptor, the walk goes
through the segment it names, descriptor by descriptor, and a Segment or Last
Segment descriptor in the last place of a segment continues the walk in the
segment it names. The list ends after SGL1 as a data block, or after the last
descriptor of a segment when that descriptor is a data block.

The data of the command is the data blocks in walk order, laid end to end,
so transfer byte ``t`` is byte ``t`` of that sequence. The transfer length
``L`` is (NLB + 1) times the block size for Read and Write and (NR + 1)
times 16 for Dataset Management. A data block of length 0 moves nothing. A
list that describes more than ``L`` bytes is accepted, and no data beyond
byte ``L - 1`` is read or written.

A descriptor is needed when the data blocks before it in walk order hold
fewer than ``L`` bytes. Only needed descriptors are checked.

For example, a 12 KiB Read whose SGL1 is a Last Segment descriptor of length
48 reads one segment of three descriptors. With data blocks of 2 KiB at
0x1_0000_0800, 8 KiB at 0x2_0000_0000 and 4 KiB at 0x3_0000_0000, the first
10 KiB come from the first two blocks and the last 2 KiB from the start of
the third.

Errors
~~~~~~

Each needed descriptor is checked in the order below, and the first check
that fails gives the command's status. Each of these statuses has DNR set.

=====  ======================================================  ==========================
Order  Check                                                   Status (SCT/SC)
=====  ======================================================  ==========================
1      Type not 0h, 2h or 3h, or subtype not 0h                0/11h SGL Descriptor Type
                                                               Invalid
2      A Segment or Last Segment descriptor that is not the    0/0Eh Invalid Number of
       last descriptor of its segment                          SGL Descriptors
3      A Segment or Last Segment descriptor whose length is    0/0Dh SGL Segment
       0 or not a multiple of 16, or whose address is not a    Descriptor Invalid
       multiple of 16, or that is the last descriptor of a
       segment named by a Last Segment descriptor
4      A Data Block descriptor whose address or length is not  0/0Fh Data SGL Length
       a multiple of 4                                         Invalid
=====  ======================================================  ==========================

SGL1 counts as the last descriptor of its segment. When every needed
descriptor passes and the list ends with fewer than ``L`` bytes described,
the command completes with 0/0Fh Data SGL Length Invalid.

A segment read answered poisoned, UR or CA on any beat puts every descriptor
it carries at fault with 0/04h Data Transfer Error, with DNR clear as for a
PRP list read. The first needed
descriptor at fault in walk order decides the status, whichever kind of
fault it has. A failed read that carries no needed descriptor may or may not
fail the command with Data Transfer Error, because the block may have read
it ahead of knowing that it was not needed.

These errors are found while the command runs, so they follow the rules for
run-time failures in the status section. The chunks before the one that
needs the faulty descriptor are dispatched and finish, and no data of that
chunk or a later one is written to the host. For example, a 16 KiB Read
whose third data block has length 0x3FE completes with Data SGL Length
Invalid, and may have written the bytes of the chunks before the one that
holds that block's first byte.

Segment reads
~~~~~~~~~~~~~

Segment reads go out on the host read channel as PRP list reads do. They
may use any free read ID, and data reads always leave four IDs for them and
for SQE and PRP list reads (Sizes). A read of a segment is at most 512 bytes, starts on a
descriptor boundary and never crosses a 512-byte boundary, so a segment of
2 KiB at a 512-byte boundary takes four reads. Reads are whole 32-byte beats,
so a read may also cover the 16 bytes past the segment's end, and the next
read of the segment may start one descriptor before the end of the last one.
Descriptors outside the segment are never used. The block reads each segment it follows from its start and in address
order, and may stop before its end. It follows a segment only through a
Segment or Last Segment descriptor that passes checks 1 to 3 and is the last
descriptor of SGL1 or of a segment it has read. It may read descriptors and
segments that turn out not to be needed. It never reads a segment for a
command that has completed.

Data reads and writes of an SGL command follow the data blocks. A host
access never crosses a 4 KiB boundary of host address or the end of a data
block, and a write strobes only bytes of the needed part of a data block.
So a data block of 4 bytes costs one host read or write of its own.

Resets, shutdown and Abort
~~~~~~~~~~~~~~~~~~~~~~~~~~

A controller reset, an FLR, an abrupt shutdown and an Abort end an SGL
command as they end a PRP one. A segment read that is needed after an abrupt
shutdown has stopped host reads is never issued, and the command completes
with 0/06h Internal Error in its place, as a command whose PRP list entries
were never read does.
