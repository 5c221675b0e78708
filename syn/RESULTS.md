# Chamois-TM Synthesis and Pre-Layout Timing

## 1. Flow

The design is synthesized by Yosys (slang front end) through the stock
OpenROAD flow for ASAP7 with RVT cells, using `syn/config.mk`, and the netlist
is timed by OpenSTA against `syn/constraint.sdc`. RAMs over 4,096 bits are
tiled onto the PDK's fakeram macros by the RAM wrappers under `SYNTHESIS`.
Units are synthesized alone with their default configuration, which is the
large build.

The two timing corners are listed below.

| Corner | Cells    | Supply | Temperature | Check that decides |
|--------|----------|--------|-------------|--------------------|
| WC     | SS, NLDM | 0.63 V | 100 C       | setup              |
| BC     | FF, NLDM | 0.77 V | 25 C        | hold               |

The constraints are listed below. Every port other than a clock has a minimum
and a maximum delay. The APB clock rate is not fixed by the requirements, so
pclk is constrained at 100 MHz.

| Item                          | Value                            |
|-------------------------------|----------------------------------|
| clk period                    | 2,083 ps (480 MHz)               |
| pclk period                   | 10,000 ps, asynchronous to clk   |
| core input delay, max / min   | 1,042 ps / 50 ps                 |
| core output delay, max / min  | 1,042 ps / -50 ps                |
| APB input delay, max / min    | 5,000 ps / 50 ps                 |
| APB output delay, max / min   | 5,000 ps / -50 ps                |

Timing before layout has ideal clocks, no wire load and no buffering, so a
net of high fanout is timed with its full pin load on one driver. Recovery and
removal checks on the asynchronous resets are left to layout, because the
reset nets are unbuffered until then. The port budgets of a unit add up to one
period, so a purely combinational path from an input port to an output port
cannot meet setup in a unit run. Such paths are listed apart from
register-to-register paths, and their real budget is seen only in the full
build. Likewise every flip-flop that drives an output port directly misses
hold at BC by about 12 ps against the -50 ps minimum output delay. Hold buffers
are inserted by the layout flow, which has not been run.

## 2. Commands

Every figure in this document was produced by one of the make targets below.
Each run leaves `synth_summary.txt`, full path reports and JSON path lists in
`build/syn/reports/asap7/<design>_large/base/`.

| Target                            | Design                                                        |
|-----------------------------------|---------------------------------------------------------------|
| `make -C syn synth`               | cht_tm, large build                                           |
| `make -C syn synth-unit UNIT=<u>` | one unit top at the large build's parameters                  |
| `make -C syn pnr`                 | cht_tm small build whole, then each large-build unit, to detailed routing |

## 3. Unit Results

The table gives the cell count, the area including RAM macros and the worst
slacks of each unit run, on commit f096635 unless noted. Slacks are in
picoseconds and negative values are misses.

| Unit              | Cells   | Macros | Area (um^2) | Setup WC | Reg-to-reg setup WC | Hold BC |
|-------------------|--------:|-------:|------------:|---------:|--------------------:|--------:|
| cht_time_base     |   1,120 |      0 |       156.8 |      501 |               1,296 |     -12 |
| cht_editor        |   9,326 |      0 |     1,328.5 |     -172 |               1,070 |     -12 |
| cht_tx_select     |   8,856 |      0 |       944.7 |      -28 |               1,139 |      -6 |
| cht_stream_filter |  11,324 |      8 |    28,335.4 |      -28 |               1,352 |     -12 |
| cht_regs          |  36,593 |      0 |     4,682.2 |      451 |               1,335 |     -12 |
| cht_qm            | 159,578 |    120 |   299,958   |      112 |                 521 |     -12 |
| cht_calendar      | 358,002 |     16 |    48,663.4 |      154 |                 937 |      18 |
| cht_stats         |  34,805 |    188 |    56,340.1 |      685 |                 774 |     -12 |

Each row was measured by `make -C syn synth-unit UNIT=<unit>`. The
cht_qm row was measured after the admission was re-pipelined; the path that
missed by 1,024 ps before (stage2_class_ok to stage2_share_fail) is gone, and
the worst path into or out of the admission registers has +986 ps. The
cht_calendar row was measured on the committed revision, with the keys held
in a packed array of flip-flops. The cht_regs and cht_stats rows were measured on
commit b3f8cd9. Its first run missed by 802 ps on the read address of the counter
RAM, which a lane mux drove into 64 macro address pins; every RAM port of a
lane is now driven from flip-flops.

## 4. Worst Paths

The three worst setup paths at WC of each unit are listed below, with the
logic depth in cells between launch and capture.

| Unit              | Slack | Depth | Start                     | End                                   |
|-------------------|------:|------:|---------------------------|---------------------------------------|
| cht_time_base     |   501 |     9 | ctl[10] (port)            | lookahead[31]                         |
| cht_time_base     |   516 |     9 | ctl[10] (port)            | lookahead[30]                         |
| cht_time_base     |   525 |     9 | ctl[10] (port)            | lookahead[29]                         |
| cht_editor        |  -172 |     4 | m_axis_tready (port)      | mac_bytes[2] (port)                   |
| cht_editor        |  -172 |     4 | m_axis_tready (port)      | mac_bytes[1] (port)                   |
| cht_editor        |  -172 |     4 | m_axis_tready (port)      | mac_bytes[0] (port)                   |
| cht_tx_select     |   -28 |     1 | enable (port)             | dequeue_valid (port)                  |
| cht_tx_select     |   238 |    16 | enable (port)             | dequeue[1]                            |
| cht_tx_select     |   239 |    17 | enable (port)             | dequeue[0]                            |
| cht_stream_filter |   -28 |     1 | enable (port)             | desc_ready (port)                     |
| cht_stream_filter |   559 |     7 | tbl_req[150] (port)       | u_table bank 1 macro addr_in[0]       |
| cht_stream_filter |   559 |     7 | tbl_req[150] (port)       | u_table bank 1 macro addr_in[0]       |
| cht_regs          |   451 |    11 | status[62] (port)         | u_core.csr[1963]                      |
| cht_regs          |   454 |    12 | status[62] (port)         | u_core.csr[1820]                      |
| cht_regs          |   454 |    12 | status[62] (port)         | u_core.csr[1819]                      |
| cht_qm            |   112 |     - | u_shaper.enqueue1_sq[0]   | cal_update[102] (port)                |
| cht_calendar      |   154 |    20 | u_staging.valid_q[1]      | release_entry[86] (port)              |
| cht_calendar      |   154 |    20 | u_staging.valid_q[1]      | release_entry[78] (port)              |
| cht_calendar      |   156 |    20 | u_staging.valid_q[1]      | release_entry[87] (port)              |
| cht_stats         |   685 |     9 | tbl_req[147] (port)       | tbl_rsp[126]                          |
| cht_stats         |   702 |     8 | tbl_req[150] (port)       | u_admit.op_wdata_q[52]                |
| cht_stats         |   702 |     8 | tbl_req[150] (port)       | u_admit.op_wdata_q[51]                |

The worst register-to-register setup path of each unit is listed below.

| Unit              | Slack | Depth | Start                     | End                                 |
|-------------------|------:|------:|---------------------------|-------------------------------------|
| cht_time_base     | 1,296 |    10 | now[0]                    | now[31]                             |
| cht_editor        | 1,070 |    20 | u_tag.out_beat[68]        | u_tx.m_axis_tdata[17]               |
| cht_tx_select     | 1,139 |    17 | sized[33]                 | outstanding[219]                    |
| cht_stream_filter | 1,352 |    10 | lookup_valid              | u_table bank 0 macro addr_in[0]     |
| cht_regs          | 1,335 |    12 | u_core.kind[4]            | u_core.u_counters.fcs_count[500]    |
| cht_qm            |   521 |     - | u_shaper.enqueue2_link    | shaper link RAM macro address pin   |
| cht_calendar      |   937 |    22 | phase_q[1]                | due_q[631]                          |
| cht_stats         |   774 |    15 | u_drop lane 1 value3[0]   | u_drop lane 1 value3[26]            |

## 5. Known Issues

The open timing and synthesis issues are listed below.

| Design        | Issue                                                                                           | Measured by                                   |
|---------------|-------------------------------------------------------------------------------------------------|-----------------------------------------------|
| cht_qm        | 480 max-slew violations before buffering, 66 of them on the occupancy RAM write nets; the occupancy RAM output feeds the share compare without a register | `make -C syn synth-unit UNIT=cht_qm` |
| cht_tm        | The full large build has not been synthesized, so it has no figures                               | `make -C syn synth`                           |
| cht_editor    | Port-to-port setup miss of 172 ps from m_axis_tready to mac_bytes at the unit's port budget     | `make -C syn synth-unit UNIT=cht_editor`      |
| cht_tx_select | Port-to-port setup miss of 28 ps from enable to dequeue_valid at the unit's port budget         | `make -C syn synth-unit UNIT=cht_tx_select`   |
| cht_stream_filter | Port-to-port setup miss of 28 ps from enable to desc_ready at the unit's port budget        | `make -C syn synth-unit UNIT=cht_stream_filter` |
| all units but cht_calendar | Hold misses of 6 ps to 12 ps at BC from a flip-flop straight to an output port      | each unit's `synth-unit` run                  |
| cht_calendar, cht_qm | Both units are past 40,000 cells, and `make -C syn pnr` lays them out at full size, which is not expected to fit the machine | cell counts above |

The cht_qm admission path that missed by 1,024 ps held the decision, a
stream address compare, the occupancy increment select and the share compare
in one cycle, behind an unbuffered write address net to 32 register-file
macros. The admission now drives the RAM's write port from flip-flops and
compares each forwarding candidate with the share in parallel.

The following have not been run:

- `make -C syn pnr`, so there is no layout, routing, DRC or post-layout slack.
- `make -C syn synth` to completion on the committed design.
- The gate-level test of the synthesized netlist in Icarus.
