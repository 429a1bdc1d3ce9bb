// Phase fields outside the start cycle, for the benches that launch phases themselves

function automatic void scramble_phase(virtual acf_phase_if phase);
  phase.start <= 1'b0;
  phase.context_id <= CONTEXT_WIDTH'($urandom);
  phase.job <= JOB_INDEX_WIDTH'($urandom);
  phase.attempt <= ATTEMPT_WIDTH'($urandom);
  phase.from_channel <= 1'($urandom);
  phase.code <= code_e'($urandom_range(2));
  phase.shortening <= POS_WIDTH'($urandom);
  phase.algorithm <= algorithm_e'($urandom_range(1));
  phase.tau8 <= SCALE_WIDTH'($urandom);
  phase.lambda8 <= SCALE_WIDTH'($urandom);
endfunction
