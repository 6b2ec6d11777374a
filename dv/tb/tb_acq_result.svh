// =============================================================================
// tb_acq_result.svh : acquisition result readout against expected candidates
// =============================================================================

  typedef struct {
    logic [31:0]     status;
    logic [31:0]     main_power;
    logic [31:0]     second_power;
    logic [31:0]     hyp;
    logic [31:0]     second_hyp;
    longint unsigned t0;
  } result_t;

  longint unsigned t0_seen = 0;

  // Offsets from the segment start, SEEN_T0 for the T0 of the last result read and
  // ZERO_T0 for zero
  function automatic longint unsigned expected_t0(int band, longint offset);
    if (offset == ZERO_T0) begin
      return 0;
    end
    if (offset == SEEN_T0) begin
      return t0_seen;
    end
    return segment_base[band] + longint'(offset);
  endfunction

  task automatic read_result(output result_t result);
    logic [31:0] t0_low;
    logic [31:0] t0_high;
    acq_read(RES_STATUS, result.status);
    acq_read(RES_MAIN, result.main_power);
    acq_read(RES_SECOND, result.second_power);
    acq_read(RES_HYP, result.hyp);
    acq_read(RES_SECOND_HYP, result.second_hyp);
    acq_read(RES_T0_LO, t0_low);
    acq_read(RES_T0_HI, t0_high);
    result.t0 = {t0_high, t0_low};
  endtask

  // Reads the oldest result and matches it to the candidate of its T0.
  // chosen is the index of that candidate, or -1.
  task automatic check_result(input string label, input int count, output int chosen,
                              output result_t result);
    chosen = -1;
    read_result(result);
    t0_seen = result.t0;
    $display(
        "result %s: status %08h main %0d second %0d hyp %0d quarter %0b bin %0d second hyp %0d T0 %0d",
        label, result.status, result.main_power, result.second_power, result.hyp[14:0],
        result.hyp[15], result.hyp[23:16], result.second_hyp[14:0], result.t0);

    for (int index = 0; index < count; index++) begin
      if (result.t0 == expected_t0(candidates[index].band, candidates[index].t0_offset)) begin
        chosen = index;
        break;
      end
    end
    if (chosen < 0) begin
      fail($sformatf(
           "%s: T0 %0d is none of the expected starts after sample %0d",
           label,
           result.t0,
           segment_base[candidates[0].band]
           ));
      return;
    end

    if ((result.status & candidates[chosen].status_mask) !==
        (candidates[chosen].status & candidates[chosen].status_mask)) begin
      fail($sformatf(
           "%s: status %08h, expected %08h under mask %08h",
           label,
           result.status,
           candidates[chosen].status,
           candidates[chosen].status_mask
           ));
    end
    if (candidates[chosen].exact != 0) begin
      if (result.main_power !== candidates[chosen].main_power) begin
        fail($sformatf(
             "%s: main power %0d, expected %0d",
             label,
             result.main_power,
             candidates[chosen].main_power
             ));
      end
      if (result.second_power !== candidates[chosen].second_power) begin
        fail($sformatf(
             "%s: second power %0d, expected %0d",
             label,
             result.second_power,
             candidates[chosen].second_power
             ));
      end
      if (result.hyp !== candidates[chosen].hyp) begin
        fail($sformatf(
             "%s: hypothesis word %08h, expected %08h", label, result.hyp, candidates[chosen].hyp));
      end
      if (result.second_hyp !== candidates[chosen].second_hyp) begin
        fail($sformatf(
             "%s: second hypothesis %0d, expected %0d",
             label,
             result.second_hyp,
             candidates[chosen].second_hyp
             ));
      end
    end
  endtask

  task automatic check_snap_t0(int number, longint band, longint offset);
    logic [31:0] low;
    logic [31:0] high;
    acq_read(SNAP_T0_LO, low);
    acq_read(SNAP_T0_HI, high);
    if ({high, low} !== expected_t0(int'(band), offset)) begin
      fail($sformatf(
           "line %0d: snapshot T0 %0d, expected %0d",
           number,
           {
             high, low
           },
           expected_t0(
               int'(band), offset
           )
           ));
    end
  endtask

  // ===========================================================================
  // Script accesses
  // ===========================================================================

  function automatic void check_write(int number, longint offset, logic [31:0] data, logic error,
                                      logic expect_error);
    if (error !== expect_error) begin
      fail($sformatf(
           "line %0d: write of %08h to %03h, error %0b, expected %0b",
           number,
           data,
           offset,
           error,
           expect_error
           ));
    end
  endfunction

  function automatic void check_read(int number, longint offset, logic [31:0] data, logic error,
                                     logic [31:0] expected, logic [31:0] mask,
                                     logic expect_error);
    if (error !== expect_error) begin
      fail($sformatf(
           "line %0d: read of %03h, error %0b, expected %0b", number, offset, error, expect_error));
    end else if ((data & mask) !== (expected & mask)) begin
      fail($sformatf(
           "line %0d: read of %03h gave %08h, expected %08h under mask %08h",
           number,
           offset,
           data,
           expected,
           mask
           ));
    end
  endfunction
