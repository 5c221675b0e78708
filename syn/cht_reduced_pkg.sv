// =============================================================================
// cht_reduced_pkg.sv : reduced unit sizes for layout runs
// =============================================================================

package cht_reduced_pkg;

  import cht_pkg::*;

  // Small build values except the sizes that set the unit's cell count.
  // 256 streams is the least that keeps the bucket empty times in a RAM
  // macro, as in both builds. At 64 they fall below the RAM wrapper's macro
  // limit and take about 10,000 cells of flip-flops.
  localparam cht_cfg_t REGULATOR = '{
      ports: 2,
      line_rate_mbps: 2500,
      streams: 256,
      meters: 256,
      descriptors: 4096,
      latency_classes: 4,
      traffic_classes: 8,
      ring_entries: 32,
      staging_entries: 32,
      lookahead_cycles: 64,
      scan_lanes: 32
  };

  // The meter keeps the small build, because 64 meters synthesized to more
  // cells than the large build's 1,024
  localparam cht_cfg_t METER = CHT_SMALL;

  // Few streams, because the stream occupancy counts are flip-flops at these
  // sizes
  localparam cht_cfg_t QM = '{
      ports: 2,
      line_rate_mbps: 2500,
      streams: 8,
      meters: 256,
      descriptors: 512,
      latency_classes: 4,
      traffic_classes: 8,
      ring_entries: 32,
      staging_entries: 32,
      lookahead_cycles: 64,
      scan_lanes: 32
  };

  // The selector is built from groups of 32 slots, so 64 slots at least.
  // Fewer ports would leave fewer slots, so the staging set is cut to six
  // entries instead, which brings the unit under 40,000 cells.
  localparam cht_cfg_t CALENDAR = '{
      ports: 4,
      line_rate_mbps: 2500,
      streams: 1024,
      meters: 256,
      descriptors: 4096,
      latency_classes: 4,
      traffic_classes: 8,
      ring_entries: 32,
      staging_entries: 6,
      lookahead_cycles: 64,
      scan_lanes: 8
  };

  // The statistics unit keeps the small build. At the large build's sizes
  // its 29 deep counter RAMs need a core of 255,000 um^2, whose power grid
  // took the detailed router past 18 GB in its first iteration.
  localparam cht_cfg_t STATS = CHT_SMALL;

  // The port count is the only size of transmission selection
  localparam cht_cfg_t TX_SELECT = '{
      ports: 1,
      line_rate_mbps: 2500,
      streams: 1024,
      meters: 256,
      descriptors: 4096,
      latency_classes: 4,
      traffic_classes: 8,
      ring_entries: 32,
      staging_entries: 32,
      lookahead_cycles: 64,
      scan_lanes: 32
  };

endpackage
