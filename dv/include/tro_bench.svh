// Pieces shared by the unit benches

`ifndef TRO_BENCH_SVH
`define TRO_BENCH_SVH

// Cover points. The bench declares cover_e, whose last member is CoverCount, and
// cover_count(point), the number of times the point has been hit so far. At
// every falling edge COVERAGE samples each point whose count rose since the
// edge before, and ON_RISE runs for it with the index in point.
`define TRO_COVER_SAMPLE(COVERAGE, ON_RISE=) \
  int cover_seen[CoverCount]; \
\
  initial foreach (cover_seen[point]) cover_seen[point] = 0; \
\
  always @(negedge clk) begin : cover_sample \
    int count; \
    for (int point = 0; point < CoverCount; point++) begin \
      count = cover_count(cover_e'(point)); \
      if (count > cover_seen[point]) begin \
        COVERAGE.sample(cover_e'(point)); \
        ON_RISE \
      end \
      cover_seen[point] = count; \
    end \
  end

// A check of every cover point at the end of the test, as a task named
// check_cover_counts that reports through the bench's pass_check and
// fail_check
`define TRO_COVER_CHECK \
  task automatic check_cover_counts(); \
    cover_e point; \
    for (int index = 0; index < CoverCount; index++) begin \
      point = cover_e'(index); \
      if (cover_count(point) == 0) fail_check($sformatf("cover point %s never hit", point.name())); \
      else pass_check(); \
    end \
  endtask

`endif
