=======================================
puf_link single-wire link specification
=======================================

.. contents::
   :depth: 2

1. Overview
===========

``puf_link`` is the tool head's one signal contact to the arm: a half-duplex,
Manchester-coded link over one wire with a pull-up (idle high), with framing,
CRC-16/CCITT, stop-and-wait acknowledged delivery and collision detection.
The same RTL serves both ends of the wire; the ``ROLE`` parameter decides only
the collision back-off. A processor can use it alone through its Wishbone
slave (TX and RX FIFO windows), or a client block (``puf_auth``) through its
client byte streams; the ROUTE setting selects which.

2. Parameters
=============

===========  =======  ===========================================================
parameter    default  range and meaning
===========  =======  ===========================================================
MAX_PAYLOAD  64       1 to 255: largest payload of a DATA frame, in bytes
ROLE         0        0: HEAD, 1: ARM; selects the back-off sequence (section 6)
===========  =======  ===========================================================

3. Ports of ``puf_link``
========================

==================  =====  =====  =============================================================
port                dir    width  meaning
==================  =====  =====  =============================================================
clk_i               in     1      the single clock (400 MHz target)
rst_ni              in     1      active-low reset, asynchronous assert, synchronous deassert
wb_cyc_i            in     1      Wishbone B4 pipelined slave, as the other blocks'
wb_stb_i            in     1
wb_we_i             in     1
wb_adr_i            in     12     byte address; bits [1:0] ignored
wb_dat_i            in     32
wb_sel_i            in     4
wb_dat_o            out    32     from a flop
wb_ack_o            out    1      from a flop
wb_err_o            out    1      from a flop
wb_stall_o          out    1
irq_o               out    1      from a flop
link_tx_o           out    1      from a flop: the level driven while ``link_oe_o`` is high
link_oe_o           out    1      from a flop: 1 drives the wire, 0 releases it to the pull-up
link_rx_i           in     1      the wire as read back; asynchronous, through the
                                  synchronizer wrapper ``puf_sync_2ff``
cli_tx_valid_i      in     1      client TX byte stream: one message per frame
cli_tx_ready_o      out    1
cli_tx_data_i       in     8
cli_tx_last_i       in     1      marks the message's last byte
cli_tx_done_o       out    1      from a flop: one-cycle strobe, one per client message
cli_tx_status_o     out    4      from a flop, valid with ``cli_tx_done_o``: 0 sent and
                                  acknowledged, else the failure's error code (section 9)
cli_rx_valid_o      out    1      client RX byte stream: one delivered message
cli_rx_ready_i      in     1
cli_rx_data_o       out    8
cli_rx_last_o       out    1      marks the message's last byte
==================  =====  =====  =============================================================

A transfer on a stream is a cycle with valid and ready both high. Push-pull
use: ``link_oe_o`` high for the whole frame with ``link_tx_o`` the line level.
Open-drain use: ``link_tx_o`` low, ``link_oe_o`` high exactly while the line
is to be low. The setting is a register (section 10); either way the line is
released (``link_oe_o`` low) outside frames and at reset.

4. Client streams
=================

This is the interface a client block is built against; it does not change
with the link's internals.

TX. While ROUTE selects the client streams and no client message is in
flight, ``cli_tx_ready_o`` is high and the link takes a message's bytes, one
per transfer, into its TX frame buffer; the transfer with ``cli_tx_last_i``
ends the message (1 to MAX_PAYLOAD bytes). ``cli_tx_ready_o`` then stays low
until the message ends: exactly one ``cli_tx_done_o`` strobe per message,
with ``cli_tx_status_o`` 0 when the DATA frame was acknowledged, or the error
code of the failure (no ACK after the retries, collision, line stuck, a
message longer than MAX_PAYLOAD, the link disabled or reset by the host). A
message longer than MAX_PAYLOAD is not sent: its bytes are taken and dropped
up to its last byte and its status is LENGTH. A client waits for the strobe
before its next message.

RX. Each DATA frame received whole, with a good CRC and not a duplicate, is
delivered once, in order of arrival: its payload bytes in order, one per
transfer, ``cli_rx_last_o`` on the last. A DATA frame of length 0 is
acknowledged and counted but not delivered on the client stream. The client
may hold ``cli_rx_ready_i`` low as long as it likes; a frame that arrives while
both RX buffers are full is dropped and answered with NAK (RX_OVERFLOW).

A client such as ``puf_auth`` connects its own ports ``lnk_tx_*`` and
``lnk_rx_*`` one to one to these, on the same clock.
