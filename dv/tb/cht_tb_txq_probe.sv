// =============================================================================
// cht_tb_txq_probe.sv : transmission queue appends for the testbench
// =============================================================================

package cht_tb_txq_probe_pkg;

  typedef struct {
    longint unsigned stamp;
    int unsigned     tq;
    bit              shaped;
    int unsigned     length;
    bit              tag_present;
  } append_note_t;

  // Notes by the path of the cht_tm instance that holds the queues, so that
  // each of several chained instances reads its own
  append_note_t append_notes[string][$];

  // Path up to and including the instance named u_dut, without Verilator's
  // TOP prefix
  function automatic string owner_of(string path);
    string name = path;
    if (name.len() > 4 && name.substr(0, 3) == "TOP.") name = name.substr(4, name.len() - 1);
    for (int i = 0; i + 5 <= name.len(); i++)
    if (name.substr(i, i + 4) == "u_dut" && (i + 5 == name.len() || name[i+5] == "."))
      return name.substr(0, i + 4);
    return name;
  endfunction

endpackage

module cht_tb_txq_probe
  import cht_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        shaped_valid,
    input logic        shaped_ready,
    input tq_t         shaped_tq,
    input cht_tx_rec_t shaped_rec,
    input logic        unshaped_valid,
    input logic        unshaped_ready,
    input tq_t         unshaped_tq,
    input cht_tx_rec_t unshaped_rec
);
  import cht_tb_txq_probe_pkg::*;

  string owner;

  initial owner = owner_of($sformatf("%m"));

  // Stamped with the simulation time of the edge that ends the cycle, which
  // the environment maps back to its own cycle count
  always @(posedge clk)
    if (rst_n === 1'b1) begin
      if (shaped_valid && shaped_ready)
        append_notes[owner].push_back('{$time, 32'(shaped_tq), 1'b1, 32'(shaped_rec.length),
                                      shaped_rec.tag_present});
      if (unshaped_valid && unshaped_ready)
        append_notes[owner].push_back('{$time, 32'(unshaped_tq), 1'b0, 32'(unshaped_rec.length),
                                      unshaped_rec.tag_present});
    end

endmodule

bind cht_qm_txq cht_tb_txq_probe u_tb_txq_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .shaped_valid  (shaped_valid),
    .shaped_ready  (shaped_ready),
    .shaped_tq     (shaped_tq),
    .shaped_rec    (shaped_rec),
    .unshaped_valid(unshaped_valid),
    .unshaped_ready(unshaped_ready),
    .unshaped_tq   (unshaped_tq),
    .unshaped_rec  (unshaped_rec)
);
