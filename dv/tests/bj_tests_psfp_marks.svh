// Yellow marking on the way out and wildcard stream filters

localparam int YELLOW_VID = 10;
localparam int YELLOW_LENGTH = 300;

// Arrival DEI of the color-aware stream, and what its meter makes of each frame
bit aware_dei[8] = '{1, 0, 1, 1, 0, 0, 1, 0};

// Frames leave tagged everywhere but port 3. Each stream has a meter without refill, so the
// colors follow from the bucket sizes alone.
task test_psfp_yellow();
  int marked_min;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  vlan_set(YELLOW_VID, 9'h1FF, 9'h008, 1);
  reg_write(port_addr(6, PREG_VLAN), YELLOW_VID);
  reg_write(port_addr(7, PREG_VLAN), YELLOW_VID);

  psfp_write(TBL_STREAM_ID, 1, sid_da_vid(station_mac(1), YELLOW_VID, 1));
  psfp_write(TBL_STREAM_ID, 2, sid_da_vid(BROADCAST, YELLOW_VID, 2));
  psfp_write(TBL_STREAM_ID, 3, sid_da_vid(station_mac(5), YELLOW_VID, 3));
  psfp_write(TBL_STREAM_ID, 4, sid_da_vid(station_mac(4), YELLOW_VID, 4));
  psfp_write(TBL_STREAM_ID, 5, sid_da_vid(station_mac(0), YELLOW_VID, 5));
  psfp_write(TBL_STREAM_ID, 6, sid_da_vid(station_mac(2), YELLOW_VID, 6));
  for (int s = 1; s <= 5; s++) begin
    psfp_write(TBL_METER, s, (s == 5) ? meter_word(0, 2000, 0, 600, 0, 1) :
               meter_word(0, 1000, 0, 1000));
    psfp_write(TBL_FILTER, s, filter_word(0, 0, 1, s));
  end
  psfp_write(TBL_FILTER, 6, filter_word(0, 0));

  // VID-tagged unicast: three green, three yellow, then red
  for (int n = 0; n < 8; n++)
    send(0, 0, frame_tag(station_mac(1), 0, YELLOW_VID, 2, 0, YELLOW_LENGTH));
  wait_quiet();

  // Broadcast: yellow copies get DEI where they leave tagged, port 3 gets them untagged
  for (int n = 0; n < 7; n++)
    send(2, 0, frame_tag(BROADCAST, 2, YELLOW_VID, 5, 0, YELLOW_LENGTH));
  wait_quiet();

  // Untagged and priority-tagged arrivals get a tag pushed or a VID set, with DEI on yellow
  for (int n = 0; n < 7; n++) begin
    send(6, 0, frame_len(station_mac(5), 6, YELLOW_LENGTH));
    send(7, 1, frame_tag(station_mac(4), 7, 0, 3, 0, YELLOW_LENGTH));
  end
  wait_quiet();

  // Color aware: DEI 1 comes in yellow and goes red once the excess bucket is empty,
  // even with committed tokens left
  foreach (aware_dei[i])
    send(1, 0, frame_tag(station_mac(0), 1, YELLOW_VID, 4, aware_dei[i], YELLOW_LENGTH));
  wait_quiet();

  // Filtered without a meter: DEI passes unchanged either way
  for (int n = 0; n < 4; n++)
    send(5, 0, frame_tag(station_mac(2), 5, YELLOW_VID, 1, n % 2, 200));

  psfp_finish();

  // Yellow copies: 3 unicast, 3 broadcast frames to 7 tagged egresses, 3 and 3 pushed or
  // rewritten tags, and 2 color-aware frames that came in with DEI already set
  marked_min = 3 + 3 * 7 + 3 + 3 + 2;
  $display("FIGURE psfp_yellow_marked %0d copies", model.yellow_marked);
  check(model.yellow_marked == marked_min, $sformatf(
        "the model marked %0d copies yellow, the stimulus gives %0d",
        model.yellow_marked, marked_min));
endtask

// Wildcard filters

function logic [255:0] wildcard_word(int pcp, int max_sdu, int gate, bit meter_en = 0,
                                     int meter = 0, bit enable = 1);
  logic [255:0] e;
  e = filter_word(max_sdu, gate, meter_en, meter, enable);
  e[32] = 1'b1;
  e[35:33] = 3'(pcp);
  return e;
endfunction

// Filters by priority for unidentified frames, beside identified streams. Wildcards 10 and 40
// both take PCP 3 and the lower one must win, so gate 40 is closed. Filter 15 is a disabled
// wildcard for PCP 6 ahead of wildcard 20, whose gate is closed. Handle 20 also belongs to an
// identification entry, whose frames must then pass unfiltered.
task test_psfp_wildcard();
  int Rounds = 3;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  reg_write(port_addr(6, PREG_VLAN), 32'(3 << 12 | 1));
  reg_write(port_addr(7, PREG_VLAN), 32'(6 << 12 | 1));
  sgate_set(20, 0);
  sgate_set(40, 0);

  psfp_write(TBL_STREAM_ID, 1, sid_da_vid(station_mac(3), 1, 5));
  psfp_write(TBL_STREAM_ID, 2, sid_da_vid(station_mac(4), 1, 7));
  psfp_write(TBL_STREAM_ID, 3, sid_da_vid(station_mac(5), 1, 20));
  psfp_write(TBL_FILTER, 5, filter_word(0, 5));
  psfp_write(TBL_FILTER, 7, filter_word(0, 7, 0, 0, 0));
  psfp_write(TBL_FILTER, 10, wildcard_word(3, 200, 10));
  psfp_write(TBL_FILTER, 15, wildcard_word(6, 0, 15, 0, 0, 0));
  psfp_write(TBL_FILTER, 20, wildcard_word(6, 0, 20));
  psfp_write(TBL_FILTER, 30, wildcard_word(1, 0, 30, 1, 30));
  psfp_write(TBL_FILTER, 40, wildcard_word(3, 0, 40));
  psfp_write(TBL_METER, 30, meter_word(0, 1000, 0, 0));

  for (int round = 0; round < Rounds; round++) begin
    // Identified stream with PCP 3 over the wildcard's maximum SDU: filter 5, passes
    send(0, 0, frame_tag(station_mac(3), 0, 1, 3, 0, 400));
    send(1, 0, frame_tag(station_mac(3), 1, 0, 6, 0, 150));

    // Unidentified PCP 3 from a tag or the default PCP: wildcard 10 and its maximum SDU
    send(0, 0, frame_tag(station_mac(2), 0, 1, 3, 0, 150));
    send(2, 1, frame_tag(station_mac(1), 2, 0, 3, 0, 201));
    send(6, 0, frame_len(station_mac(1), 6, 200));
    send(6, 0, frame_len(station_mac(0), 6, 500));

    // Unidentified PCP 6: wildcard 20 behind the disabled 15, gate closed
    send(7, 0, frame_len(station_mac(0), 7, 128));
    send(3, 0, frame_tag(station_mac(0), 3, 1, 6, 0, 300));

    // Identified with a disabled filter, or with a wildcard filter as its handle: unfiltered
    send(1, 0, frame_tag(station_mac(4), 1, 1, 6, 0, 250));
    send(7, 1, frame_len(station_mac(5), 7, 180));

    // Unidentified PCP 1: wildcard 30 meters them; PCP 5 has no wildcard
    send(4, 0, frame_tag(station_mac(6), 4, 1, 1, 0, 300));
    send(4, 0, frame_tag(station_mac(6), 4, 1, 1, 0, 300));
    send(5, 0, frame_tag(station_mac(7), 5, 1, 5, 0, 600));

    // A trapped frame with PCP 3 is never filtered
    send(2, 0, frame_tag(LINK_LOCAL | 48'h0E, 2, 1, 3, 0, 128));
    wait_quiet();
  end

  psfp_finish();
  check(stats.filter[10][FLT_DISCARD_SDU] == 2 * Rounds && stats.filter[20][FLT_DISCARD_GATE] ==
        2 * Rounds && stats.filter[30][FLT_RED] == 2 * Rounds - 3 && stats.filter[40][FLT_MATCHING]
        == 0 && stats.filter[5][FLT_PASSING] == 2 * Rounds, $sformatf(
        "the model took the wildcard rules otherwise than the stimulus intends (SDU %0d, gate %0d, red %0d, filter 40 %0d, filter 5 %0d)",
        stats.filter[10][FLT_DISCARD_SDU], stats.filter[20][FLT_DISCARD_GATE],
        stats.filter[30][FLT_RED], stats.filter[40][FLT_MATCHING], stats.filter[5][FLT_PASSING]));
endtask

task run_psfp_marks_test(string name);
  case (name)
    "psfp_yellow": test_psfp_yellow();
    "psfp_wildcard": test_psfp_wildcard();
    default: run_bank_test(name);
  endcase
endtask
