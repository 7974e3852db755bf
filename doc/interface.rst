Abha-D2D interface specification
================================

Abha-D2D is one die-to-die adapter. Two instances face each other across 16
data lanes and 2 spare lanes and carry AXI4 in both directions in 256-byte
flits protected by CRC-32 and go-back-N replay. Every port is synchronous to
``clk`` (333.33 MHz, 3.0 ns) except ``sb_rx``, which is asynchronous and is
synchronized inside. ``rst_n`` is a synchronous, active-low reset, and it may
be low for a single cycle. While ``rst_n`` is low every valid and ready output
is low, the PHY transmit words are zero and ``sb_tx`` is low.

This page gives the ports and the rules that hold across units. The pages
included at the end give the lane, training, flit, AXI and register rules in
full.

Ports
-----

=====================  =====  =========  =============================================
Port                   Dir    Width      Description
=====================  =====  =========  =============================================
``clk``                in     1          adapter clock
``rst_n``              in     1          synchronous reset, active low
``phy_tx_data``        out    1152       18 lanes of 64 bits, lane ``l`` in bits
                                         ``64*l+63:64*l``
``phy_tx_ready``       in     1          the PHY takes ``phy_tx_data`` in this cycle
``phy_rx_data``        in     1152       18 received lane words
``phy_rx_valid``       in     1          ``phy_rx_data`` holds one word per lane
``sb_tx``              out    1          sideband transmit bit, idles high, low in reset
``sb_rx``              in     1          sideband receive bit, asynchronous
``s_axi_*``            --     --         AXI4 slave: 8-bit IDs, 64-bit addresses,
                                         512-bit data, AWLOCK, AWCACHE, AWPROT,
                                         AWQOS, AWREGION (and the AR equivalents);
                                         no user signals
``m_axi_*``            --     --         AXI4 master with the same signal set
``s_stream_valid``     in     4          stream class ``c`` offers a message
``s_stream_ready``     out    4          stream class ``c`` takes it
``s_stream_data``      in     2048       64-byte message of class ``c`` in bits
                                         ``512*c+511:512*c``
``m_stream_valid``     out    4          received stream messages
``m_stream_ready``     in     4
``m_stream_data``      out    2048
``s_det_valid``        in     1          deterministic message offered
``s_det_ready``        out    1
``s_det_data``         in     128        16-byte deterministic message
``m_det_valid``        out    1          deterministic message released, no ready
``m_det_data``         out    128
``m_det_late``         out    1          the released message missed its slot
``tp_time``            out    64         visible time, 48 bits of ns and 16 of fraction
``tp_locked``          out    1          time is locked to the time master
``tp_sched_valid``     in     1          schedule event timer ``tp_sched_idx``
``tp_sched_ready``     out    1
``tp_sched_idx``       in     3
``tp_sched_time``      in     64         absolute visible time of the event
``tp_event``           out    8          one-cycle pulse when a timer fires
``s_apb_*``            --     --         APB4 slave, 12-bit address, 32-bit data,
                                         PSTRB and PPROT accepted
``irq``                out    1          level interrupt, see the register map
=====================  =====  =========  =============================================

The stream, deterministic and timing ports are built and tested unit by unit.
Their behaviour at the ports is given in the stream, deterministic and time
pages below.

Bytes are little-endian everywhere. Bit ``b`` of a field that starts at byte
``k`` is bit ``b mod 8`` of byte ``k + b/8``.

Unit interfaces and formats
---------------------------

The rules of the buses between units are in ``design/interfaces.rst``. The
pages below give everything that is seen at the ports and on the wire.

.. include:: spec/flit_format.rst
.. include:: spec/lanes.rst
.. include:: spec/link.rst
.. include:: spec/packing.rst
.. include:: spec/replay.rst
.. include:: spec/axi_slave.rst
.. include:: spec/axi_master.rst
.. include:: spec/stream.rst
.. include:: spec/deterministic.rst
.. include:: spec/time.rst
.. include:: spec/registers.rst
