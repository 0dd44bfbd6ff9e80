// =============================================================================
// saw_cov_q.sv : ring and completion status cover items
// =============================================================================

module saw_cov_q
  import saw_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [15:0] i_dq_size  [NUM_SITES],
    input logic [15:0] i_dq_prod  [NUM_SITES],
    input logic [15:0] o_dq_cons  [NUM_SITES],
    input logic [15:0] i_cq_size  [NUM_SITES],
    input logic [15:0] i_cq_cons  [NUM_SITES],
    input logic [15:0] o_cq_prod  [NUM_SITES],
    input logic        i_cpl_valid,
    input logic        o_cpl_ready,
    input cpl_t        i_cpl
);

  localparam int unsigned TYPE_LSB = 0;
  localparam int unsigned STATUS_LSB = 16;

  // The covergroups are sampled from an always block, so that each bin sees
  // the values before the clock edge.

  // ---------------------------------------------------------------------------
  // Completion status of job records
  // ---------------------------------------------------------------------------
  covergroup cpl_status with function sample (int status_code);
    status: coverpoint status_code {
      bins ok = {JOB_OK};
      bins bad_descriptor = {JOB_BAD_DESC};
      bins timeout = {JOB_TIMEOUT};
      bins poisoned = {JOB_POISONED};
    }
  endgroup

  cpl_status status_cover = new;

  always @(posedge i_clk) begin
    if (i_rst_n && i_cpl_valid && o_cpl_ready && i_cpl.data[TYPE_LSB+:8] == REC_JOB) begin
      status_cover.sample(int'(i_cpl.data[STATUS_LSB+:8]));
    end
  end

  // ---------------------------------------------------------------------------
  // Rings full and wrapping
  // ---------------------------------------------------------------------------
  // A ring is full when the producer index is one behind the consumer index
  function automatic logic ring_full(input logic [15:0] prod, input logic [15:0] cons,
                                     input logic [15:0] size);
    return (size != '0) && (((prod + 1'b1 == size) ? 16'd0 : prod + 1'b1) == cons);
  endfunction

  logic [15:0] dq_cons_r[NUM_SITES];
  logic [15:0] cq_prod_r[NUM_SITES];

  covergroup rings with function sample (int ring_code);
    ring: coverpoint ring_code {
      bins desc_full = {0}; bins desc_wrap = {1}; bins cpl_full = {2}; bins cpl_wrap = {3};
    }
  endgroup

  rings ring_cover = new;

  always @(posedge i_clk) begin
    for (int s = 0; s < NUM_SITES; s++) begin
      dq_cons_r[s] <= o_dq_cons[s];
      cq_prod_r[s] <= o_cq_prod[s];
    end
    if (i_rst_n) begin
      for (int s = 0; s < NUM_SITES; s++) begin
        if (ring_full(i_dq_prod[s], o_dq_cons[s], i_dq_size[s])) begin
          ring_cover.sample(0);
        end
        if (o_dq_cons[s] == '0 && dq_cons_r[s] != '0 && dq_cons_r[s] + 1'b1 == i_dq_size[s]) begin
          ring_cover.sample(1);
        end
        if (ring_full(o_cq_prod[s], i_cq_cons[s], i_cq_size[s])) begin
          ring_cover.sample(2);
        end
        if (o_cq_prod[s] == '0 && cq_prod_r[s] != '0 && cq_prod_r[s] + 1'b1 == i_cq_size[s]) begin
          ring_cover.sample(3);
        end
      end
    end
  end

endmodule

bind saw_q saw_cov_q u_cov_q (.*);
