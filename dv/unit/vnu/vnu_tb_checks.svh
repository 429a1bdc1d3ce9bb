// Checks shared by the two bit update benches, included into their modules

int unsigned checks;
int unsigned errors;

function automatic void note(input bit ok, input string message);
  checks++;
  if (!ok) begin
    errors++;
    $error("%s", message);
  end
endfunction

function automatic void report(input string marker);
  if (errors == 0 && checks > 0) $display("TEST PASSED %s checks=%0d", marker, checks);
  else $error("TEST FAILED %s: %0d errors", marker, errors);
endfunction

task automatic expect_word(input int file, input string word);
  string got;
  if ($fscanf(file, "%s", got) != 1 || got != word)
    $fatal(1, "vectors: expected '%s', got '%s'", word, got);
endtask

// Step fields of a group of the code
function automatic group_t with_step(input group_t group, input code_e code, input int unsigned step);
  group.step       = STEP_INDEX_WIDTH'(step);
  group.first      = step == 0;
  group.last       = step + 1 == code_steps(code);
  group.group_base = step_base(code, STEP_INDEX_WIDTH'(step));
  group.lane_valid = step_lanes(STEP_INDEX_WIDTH'(step));
  return group;
endfunction

// Lanes of a returned group: the parity of every lane, and the model's LLR, hard decision and word
// bit on valid lanes. Masked lanes must leave their word bit clear, and with masked_llr also their
// LLR and hard decision.
function automatic void check_lanes(
    input string name, input group_t group, input logic [LANE_COUNT-1:0][LLR_WIDTH-1:0] llr,
    input logic [LANE_COUNT-1:0] hard, input logic [LANE_COUNT-1:0] parity,
    input logic [LANE_COUNT-1:0] word, ref int expected_llr[$], input int unsigned base,
    input bit masked_llr);
  for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
    logic word_bit;
    word_bit = word[LANE_COUNT-1-lane];
    note(parity[lane] == ^llr[lane], $sformatf(
         "%s: lane %0d parity %0b with LLR %0d", name, lane, parity[lane], signed'(llr[lane])));
    if (group.lane_valid[lane]) begin
      int unsigned position;
      int expected;
      position = group.group_base + lane;
      expected = expected_llr[base+position];
      note(signed'(llr[lane]) == expected && hard[lane] == (expected < 0) && word_bit == (expected < 0),
           $sformatf("%s: position %0d LLR %0d hard %0b word bit %0b, expected %0d", name, position,
                     signed'(llr[lane]), hard[lane], word_bit, expected));
    end else if (masked_llr) begin
      note(llr[lane] == '0 && !hard[lane] && !word_bit, $sformatf(
           "%s: masked lane %0d leaves LLR %0d hard %0b word bit %0b", name, lane,
           signed'(llr[lane]), hard[lane], word_bit));
    end else begin
      note(!word_bit, $sformatf("%s: masked lane %0d set in its word", name, lane));
    end
  end
endfunction
