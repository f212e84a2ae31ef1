// ============================================================================
// cfy_jobq_res_chk.sv : result write-back order checker of cfy_jobq_res
// ============================================================================

`include "cfy_assert.svh"

module cfy_jobq_res_chk
  import cfy_pkg::*;
#(
    parameter int unsigned BEATS = 16
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push_valid_i,
    input logic                  push_ready_o,
    input logic [AXI_ADDR_W-1:0] push_addr_i,
    input logic                  push_write_i,
    input logic                  push_list_error_i,
    input logic                  push_last_i,
    input logic [CAND_IDX_W-1:0] push_index_i,
    input logic                  wr_req_valid_o,
    input logic                  wr_req_ready_i,
    input logic [AXI_ADDR_W-1:0] wr_req_addr_o,
    input logic [           8:0] wr_req_beats_o,
    input logic                  wr_valid_o,
    input logic                  wr_ready_i,
    input logic [AXI_DATA_W-1:0] wr_data_o,
    input logic                  wr_done_valid_i,
    input logic                  wr_done_error_i,
    input logic                  sum_valid_o,
    input logic                  sum_ready_i,
    input logic                  sum_list_error_o,
    input logic                  sum_result_error_o,
    input logic [CAND_IDX_W-1:0] sum_first_fail_o,
    input logic [CAND_CNT_W-1:0] sum_completed_o
);

  localparam int unsigned DEPTH = 256;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = 16;

  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    count_t                job;
    logic [CAND_IDX_W-1:0] index;
    logic [8:0]            beats;
  } write_t;

  typedef struct packed {
    logic                  closed;
    logic                  list_error;
    logic                  error;
    logic [CAND_IDX_W-1:0] first_fail;
    count_t                writes;
    count_t                resps;
  } job_t;

  // ==========================================================================
  // Candidates with a write, in list order
  // ==========================================================================

  write_t writes_q [DEPTH];
  write_t flight_q [DEPTH];
  job_t   jobs_q   [DEPTH];
  count_t write_in_q;
  count_t write_out_q;
  count_t flight_out_q;
  count_t data_out_q;
  logic [8:0] beat_q;
  count_t job_in_q;
  count_t sums_q;
  logic   push_take;
  logic   req_take;
  logic   sum_take;
  logic   beat_take;
  logic   beat_last;
  job_t   push_job;
  job_t   resp_job;
  // Only some fields of these are checked
  // verilator lint_off UNUSEDSIGNAL
  write_t write_next;
  write_t resp_write;
  write_t data_write;
  logic [AXI_DATA_W-1:0] beat_data;
  job_t   sum_job;
  // verilator lint_on UNUSEDSIGNAL

  assign push_take  = push_valid_i && push_ready_o;
  assign req_take   = wr_req_valid_o && wr_req_ready_i;
  assign sum_take   = sum_valid_o && sum_ready_i;
  assign write_next = writes_q[write_out_q[INDEX_W-1:0]];
  assign resp_write = flight_q[flight_out_q[INDEX_W-1:0]];
  assign data_write = flight_q[data_out_q[INDEX_W-1:0]];
  assign beat_take  = wr_valid_o && wr_ready_i;
  assign beat_last  = beat_q + 1'b1 == data_write.beats;
  assign beat_data  = wr_data_o;
  assign push_job   = jobs_q[job_in_q[INDEX_W-1:0]];
  assign resp_job   = jobs_q[resp_write.job[INDEX_W-1:0]];
  assign sum_job    = jobs_q[sums_q[INDEX_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_in_q   <= '0;
      write_out_q  <= '0;
      flight_out_q <= '0;
      data_out_q   <= '0;
      beat_q       <= '0;
      job_in_q     <= '0;
      sums_q       <= '0;
    end else begin
      if (push_take && push_write_i) write_in_q <= write_in_q + 1'b1;
      if (push_take && push_last_i) job_in_q <= job_in_q + 1'b1;
      if (req_take) write_out_q <= write_out_q + 1'b1;
      if (wr_done_valid_i) flight_out_q <= flight_out_q + 1'b1;
      if (beat_take) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
        if (beat_last) data_out_q <= data_out_q + 1'b1;
      end
      if (sum_take) sums_q <= sums_q + 1'b1;
    end
  end

  // A job entry is cleared by its first candidate, so the table needs no
  // reset. A response may meet a later candidate of its own job.
  job_t push_job_d;
  job_t resp_job_d;
  logic resp_same;

  assign resp_same = wr_done_valid_i && resp_write.job == job_in_q;

  function automatic job_t add_resp(input job_t job, input logic error,
                                    input logic [CAND_IDX_W-1:0] index);
    job_t result;
    result       = job;
    result.resps = job.resps + 1'b1;
    if (error && !job.error) begin
      result.error      = 1'b1;
      result.first_fail = index;
    end
    return result;
  endfunction

  always_comb begin
    push_job_d            = (push_index_i == '0) ? '0 : push_job;
    push_job_d.closed     = push_last_i;
    push_job_d.list_error = push_job_d.list_error || push_list_error_i;
    push_job_d.writes     = push_job_d.writes + count_t'(push_write_i);
    if (resp_same) push_job_d = add_resp(push_job_d, wr_done_error_i, resp_write.index);
    resp_job_d = add_resp(resp_job, wr_done_error_i, resp_write.index);
  end

  always_ff @(posedge clk_i) begin
    if (push_take && push_write_i) begin
      writes_q[write_in_q[INDEX_W-1:0]] <= '{push_addr_i, job_in_q, push_index_i, 9'd0};
    end
    if (req_take)
      flight_q[write_out_q[INDEX_W-1:0]] <= '{
          write_next.addr,
          write_next.job,
          write_next.index,
          wr_req_beats_o
      };
    if (push_take) jobs_q[job_in_q[INDEX_W-1:0]] <= push_job_d;
    if (wr_done_valid_i && !(push_take && resp_same)) begin
      jobs_q[resp_write.job[INDEX_W-1:0]] <= resp_job_d;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // write requests in list order, one per written candidate
  `CFY_ASSERT(a_req_written, req_take |-> write_out_q != write_in_q)
  `CFY_ASSERT(a_req_order, req_take |-> wr_req_addr_o == write_next.addr)
  `CFY_ASSERT(a_req_beats, req_take |-> wr_req_beats_o >= 9'd1 && wr_req_beats_o <= 9'(1 + BEATS))
  `CFY_ASSERT(a_beat_after_req, beat_take |-> data_out_q != write_out_q)
  `CFY_ASSERT(a_resp_after_data, wr_done_valid_i |-> flight_out_q != data_out_q)

  // every burst starts with the record of its own candidate
  `CFY_ASSERT(a_rec_first, beat_take && beat_q == '0 |-> beat_data[29:24] == 6'(data_write.index))

  // one summary per job, in job order, after every response of the job
  `CFY_ASSERT(a_sum_closed, sum_valid_o |-> sums_q != job_in_q)
  `CFY_ASSERT(
      a_sum_after_resp,
      sum_take |-> sum_job.resps == sum_job.writes && (!wr_done_valid_i || resp_write.job != sums_q))
  `CFY_ASSERT(a_sum_completed, sum_take |-> sum_completed_o == CAND_CNT_W'(sum_job.writes))
  `CFY_ASSERT(a_sum_list_error, sum_take |-> sum_list_error_o == sum_job.list_error)
  `CFY_ASSERT(a_sum_result_error, sum_take |-> sum_result_error_o == sum_job.error)
  `CFY_ASSERT(a_sum_first_fail,
              sum_take && sum_job.error |-> sum_first_fail_o == sum_job.first_fail)

endmodule
