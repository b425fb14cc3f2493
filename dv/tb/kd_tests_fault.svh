// TWO OVERLAPS IN A ROW
// kd_tb forces kd_tl's SEI back to now in the start steps of two placements a few
// clocks apart (fault injection on u_tl.sei_reg). Each window then lands on the one
// before, so the overlap guard must move it, count OVERLAP, set IRQ_STATUS.OVERLAP and
// queue an OVERLAP event naming its link. The moved windows start where SEI should
// have put them, so the scoreboard checks them as usual. Grants follow REPORTs a
// window apart, so a time load, which re-polls every link at once, provides the
// placements in a row, behind a SEI carried ahead of now.
class kd_test_overlap_twice extends kd_test_base;
  function new(kd_env env);
    super.new(env);
    use_isr = 0;
    irq_allowed[`KD_IRQ_OVERLAP] = 1;
  endfunction

  task automatic body();
    bit [31:0] status;
    bit [31:0] fill;
    bit [31:0] overlaps;
    bit [31:0] word;
    bit [31:0] expected[$];
    bit [31:0] seen[$];
    longint unsigned waited = 0;

    set_timing(100, 400, 128, 64);
    sw.set_param(`KD_GP_GMAX, 1500);
    setup_links(8, 1, 100, 400, KD_SRC_BACKLOG);
    enable();
    commit_ok();
    wait_active(8, 2_000_000);
    env.clocks(5_000);
    sw.read(`KD_A_IRQ_STATUS, status);
    if (status[`KD_IRQ_OVERLAP]) tb_error("IRQ_STATUS.OVERLAP set before any fault");

    // fault injection
    fault_links.delete();
    fault_clocks.delete();
    fault_sei_left = 2;
    time_load(env.tb.now);
    while (fault_sei_left > 0 && waited < 200_000) begin
      env.clocks(10);
      waited += 10;
    end
    if (fault_sei_left > 0) begin
      tb_error("no pair of placements to inject the fault into");
      fault_sei_left = 0;
      return;
    end
    tb_info($sformatf("start floor forced back for links %0d and %0d, %0d clocks apart", fault_links[0],
                      fault_links[1], fault_clocks[1] - fault_clocks[0]));
    if (fault_clocks[1] - fault_clocks[0] > 16) tb_error("the two faults are not a placement apart");
    foreach (fault_links[i]) begin
      word = '0;
      word[`KD_EV_CODE] = `KD_EVC_OVERLAP;
      word[`KD_EV_ID] = 8'(fault_links[i]);
      expected.push_back(word);
      model.bump(`KD_C_OVERLAP);
    end
    env.clocks(2_000);

    // counter, cause and events
    read_counter(`KD_C_OVERLAP, overlaps);
    if (overlaps != 2) tb_error($sformatf("OVERLAP reads %0d, expected 2", overlaps));
    sw.read(`KD_A_IRQ_STATUS, status);
    if (!status[`KD_IRQ_OVERLAP]) tb_error("IRQ_STATUS.OVERLAP not set");
    sw.read(`KD_A_EVT_STATUS, fill);
    repeat (fill[5:0]) begin
      sw.read(`KD_A_EVT_DATA, word);
      if (word[`KD_EV_CODE] == `KD_EVC_OVERLAP) begin
        seen.push_back(word);
      end else begin
        int found[$] = model.events.find_first_index(e) with (e == word);
        if (found.size() == 0) tb_error($sformatf("unexpected event 0x%08x", word));
        else model.events.delete(found[0]);
      end
    end
    if (seen != expected) tb_error($sformatf("OVERLAP events %p, expected %p", seen, expected));
    foreach (model.events[i]) tb_error($sformatf("event 0x%08x never seen", model.events[i]));
    model.events.delete();
  endtask
endclass

// TEST SELECTION
function automatic kd_test_base create_test_fault(string name, kd_env env);
  case (name)
    "overlap_twice": begin kd_test_overlap_twice t = new(env); return t; end
    default:         return null;
  endcase
endfunction
