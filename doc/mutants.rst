Mutants
=======

Every row of the table below is a deliberate test bug, a one-line fault that the
named test must notice. A mutant is applied only to a copy of ``rtl/`` under
``build/mutants/<id>/``. It is never written into the RTL, and no switch of the
design selects it.

Drawing
-------

We draw the lines with ``scripts/mutants_draw.py``. It collects the logic lines
of the units in ``rtl/periph`` and ``rtl/matrix`` that hold an operator from the
list below, and orders them once with ``shuf`` on a fixed random source, so the
same RTL always gives the same draw. Packages, wrappers, declarations, reset
branches, assertions and simulation-only code are left out, and so is the logic
below the ``ASSERTIONS`` label of a module, which only feeds assertions and
cover points. A reset branch is recognised also when its reset has a prefix or
an index (``hop_rst_n[hop]``).

- Half of a draw is control logic (conditions, handshakes, pointer, counter and
  state updates) and half is data logic.
- No unit gets more than two rows of a kind while other units still have lines.
- The fault of a line is picked, again with ``shuf``, from the operators that
  apply to it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operator
     - Fault
   * - ``eq_ne``
     - ``==`` and ``!=`` swapped
   * - ``and_or``
     - ``&&`` and ``||`` swapped
   * - ``drop_not``
     - one logical ``!`` removed
   * - ``add_sub``
     - binary ``+`` and ``-`` swapped
   * - ``const_step``
     - a literal moved by one
   * - ``lt_le``
     - ``<`` and ``<=`` swapped, or ``>`` and ``>=``
   * - ``invert_if``
     - an ``if`` condition negated
   * - ``bit_index``
     - a constant bit select moved to its neighbour
   * - ``swap_ternary``
     - the two arms of ``?:`` swapped
   * - ``bit_and_or``
     - binary ``&`` and ``|`` swapped

The table ``dv/mutants/mutants.tsv`` is committed before any run, and
``dv/mutants/mutants_drawn.tsv`` keeps every row as it was drawn, before its
first run. A row leaves the table only if it does not build or its line is
really gone. For each row that leaves, a later draw
(``scripts/mutants_draw.py --add N``) appends one row on a line not drawn
before, so the first draw keeps 30 standing rows.

New RTL gets rows of its own, because a draw over the whole tree rarely lands
on it. A draw restricted to the new files (``--add N --files FILE ...``) takes
its lines from those files only. When they hold too few lines of one kind, the
other kind takes the rest of the share, since small files such as a register
slice have no control line that the operators reach. These rows are added to
the 30. Every draw also appends its rows to ``dv/mutants/mutants_drawn.tsv``.

The periphery strip added eight rows this way, one draw per file:

.. list-table::
   :header-rows: 1
   :widths: 40 10 10 40

   * - File
     - Rows
     - Draw
     - Test
   * - ``omr_merge_slice.sv``
     - 2
     - 3
     - merge_slice
   * - ``omr_strip.sv``
     - 2
     - 4
     - strip
   * - ``omr_strip_station.sv``
     - 1
     - 5
     - strip
   * - ``omr_loss_sum.sv``
     - 1
     - 6
     - strip
   * - ``omr_merge_tree.sv``
     - 2
     - 7
     - merge_tree

The station and the loss sum hold one candidate line each. The merge slice
belongs to the merge tree unit but is tested by its own bench, and the strip,
its stations and the loss sum form the strip unit.

Running
-------

``make mutants`` runs every row through ``scripts/mutants_run.sh``, which also
takes a list of IDs. It first runs each named test on the unchanged RTL. A row
whose test is missing, fails there or does not compile the mutated file gets no
verdict. For every other row the line is replaced in the copy and the test is
built against the copy through ``OMR_RTL_ROOT``. A line that has moved since the
draw is followed to the nearest line that still reads as drawn, with all white
space ignored, so reformatting does not retire a row. The baseline runs on the
coverage build of ``make test`` and shares it, so CI builds each test once. A
mutant may take twice the wall-clock time of its baseline plus 120 s, where the
baseline counts the whole build even when ``make test`` made it.
``OMR_MUTANT_OUT`` moves the copies and the mutant builds away from
``build/mutants``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - killed
     - The test fails by a check, an assertion or its cycle watchdog.
   * - survived
     - The test passes.
   * - time-out, crash
     - The test ran out of wall-clock time or stopped without a failing check.
       This is not a kill.
   * - build error, line gone
     - The mutant was not run, and the row must leave the table.
   * - not run
     - The test of the row is missing, fails on the unchanged RTL or does not
       compile the file of the row.

A survivor needs a new directed test that kills it, a proof of equivalence by
eqy or a waiver. Proofs and waivers are listed in ``dv/mutants/waivers.tsv``
with the disposition ``equivalent`` or ``waived`` and a reason. The eqy
configuration of a row is ``formal/equiv/<id>/<id>.eqy``. It is run from the top
of the tree and reads the mutated copy as its gate. At most two rows are waived.
The run fails while a row has no verdict, a row must leave the table, or a
survivor has no proof or waiver.

Targeted rows
-------------

A random draw rarely lands on the few lines that changed last, so we also keep
hand-picked rows in ``dv/mutants/targeted.tsv``. They are deliberate test bugs
like the drawn ones, in the same format and run by the same script (``make
mutants`` runs both tables). The draw column reads ``hand`` and the operator
column names the fault. Each row names the cheapest test that should see the
fault, which is a unit test wherever one compiles the line. Only the top-level
tests compile the periphery, so its row takes ``top_buffer_fill``, the
shortest top-level test that both loses hits and reads the loss counter. The
strip and the loss sum are compiled by the strip test.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - ID
     - Fault
   * - T01
     - Stage two of the discriminator sampler loads from the pin instead of
       from stage one.
   * - T02
     - The pixel region enables stage two in the clock after the crossing
       strobe instead of the clock after the sampling instant.
   * - T03
     - A core takes a token while it still holds one. The row left the table
       when the take moved from the core readout to the column stage, because
       its line is gone. T08 and T09 follow the new lines.
   * - T04
     - The registered ready of the end-of-column FIFO is computed from the
       present fill instead of the next one, so it falls a clock late.
   * - T05
     - The boundary register of the loss sum drops the count of the last
       column. The row left the table when the loss sum was rewritten to add
       the two halves of the strip, because its line is gone. T10 carries the
       same fault on the new RTL.
   * - T06
     - The lost bit reaches the trigger manager straight from the matrix,
       around its boundary register.
   * - T07
     - Stage two of the sampler loads in the same clock as stage one, so the
       region counts the sample of the crossing before.
   * - T08
     - The column stage shows ready while its core holds a token, so a token
       is taken while one is held.
   * - T09
     - The column stage takes a token while its skid buffer is full, although
       its ready is low.
   * - T10
     - The column register of the strip station that serves the last column
       drops its count, so the loss sum misses the hits lost there. The counts
       now enter the strip station by station, so the fault moved from the
       loss sum to the column registers of the strip.

A targeted row that survives stays in the table as a weakness of its test. We
do not reshape the row to be killed. It is listed in ``dv/mutants/waivers.tsv``
with the disposition ``weakness`` and the gap it shows, which the run accepts
for targeted rows only and which does not count toward the two waivers.

The time-out of a row is set from its own baseline and bounds the simulation
only, so a build slowed by a loaded machine cannot use it up. The top-level
row T06 lies outside the core and links the core library of the unchanged RTL,
so it adds one build of the chip around it.

The strip rows run the strip test as CI runs it, with the reference
assertions of the strip and the loss sum active. Those assertions compare the
strip with a walk over the geometry that is written apart from the RTL, so a
kill by them counts. A run with ``+bench_checks_only`` masks those
assertions and shows whether the bench's own model sees the same fault. The
plusarg is not part of the mutant run, because the strip test has no argument
file that sets it and the run passes none of its own.

Results
-------

The result column is written by ``scripts/mutants_run.sh --doc`` from the last
run of each row.

M04 and M05 left the table because their lines are gone, and a later draw
added M31 and M32 in their place. The draws 3 to 7 added M33 to M40 on the
periphery strip, so the table holds 38 drawn rows.

The rows M01 to M32 were last run together through
``scripts/mutants_run.sh --doc`` and gave 30 killed. The last ``.ci/run``, on
two cores, gave 37 killed and one survivor over those 30 drawn and 8 targeted
rows together, the survivor being the targeted row T06, which stands as a
weakness of its test. Those rows were not run again on the new strip RTL, which
none of them mutates. M33 to M40 and the targeted row T10 were run on their own
with ``scripts/mutants_run.sh --one``, two rows at once, and all nine were
killed. M38 and T10 were killed by the assertions ``a_no_wrap`` of the loss sum
and ``a_loss_exact`` of the strip, which stop the simulation before the bench
compares its sums. We did not run them with ``+bench_checks_only``, because
every build of that run was terminated (signal 15) while the machine was short
of memory.

The ``.ci/run`` of this landing, on six cores, ran all 38 drawn and 8
targeted rows together and gave 45 killed and one survivor, again T06.

.. list-table::
   :header-rows: 1
   :widths: 5 10 7 18 9 31 10 10

   * - ID
     - Unit
     - Kind
     - Line
     - Operator
     - Change
     - Test
     - Result
   * - M01
     - core
     - data
     - ``omr_core.sv:201``
     - add_sub
     - ``pair_sum[index] = 4'(region_lost[2*index]) + 4'(region_lost[2*index+1]);``

       ``pair_sum[index] = 4'(region_lost[2*index]) - 4'(region_lost[2*index+1]);``
     - core
     - killed (check)
   * - M02
     - core
     - data
     - ``omr_core_config.sv:40``
     - eq_ne
     - ``assign read = (op_i == PIXCFG_READ) && row_hit;``

       ``assign read = (op_i != PIXCFG_READ) && row_hit;``
     - core
     - killed (check)
   * - M03
     - column
     - data
     - ``omr_core_readout.sv:127``
     - const_step
     - ``assign read_d = emit_record && !flush_i ? (REGIONS_PER_CORE'(1) << target) : '0;``

       ``assign read_d = emit_record && !flush_i ? (REGIONS_PER_CORE'(2) << target) : '0;``
     - column
     - killed (check)
   * - M06
     - pixel_region
     - data
     - ``omr_pixel_region.sv:143``
     - eq_ne
     - ``complete[e]  = entry_q[e].counting == '0;``

       ``complete[e]  = entry_q[e].counting != '0;``
     - pixel_region
     - killed (check)
   * - M07
     - pixel_region
     - data
     - ``omr_pixel_region.sv:227``
     - bit_and_or
     - ``tot_in[a][p] = tot_in[a][p] | (entry_q[b].tot[p] & {TOT_W{move_out[b][p]}});``

       ``tot_in[a][p] = tot_in[a][p] & (entry_q[b].tot[p] & {TOT_W{move_out[b][p]}});``
     - pixel_region
     - killed (check)
   * - M08
     - pixel_region
     - control
     - ``omr_pixel_region.sv:328``
     - invert_if
     - ``if (release_now[entry_q[e].previous]) begin``

       ``if (!(release_now[entry_q[e].previous])) begin``
     - pixel_region
     - killed (check)
   * - M09
     - pixel_region
     - control
     - ``omr_pixel_region.sv:354``
     - invert_if
     - ``if (match_d) begin``

       ``if (!(match_d)) begin``
     - pixel_region
     - killed (check)
   * - M10
     - adc_sequencer
     - control
     - ``omr_adc_sequencer.sv:35``
     - invert_if
     - ``end else if (bx_strobe_i) begin``

       ``end else if (!(bx_strobe_i)) begin``
     - adc_sequencer
     - killed (check)
   * - M11
     - adc_sequencer
     - data
     - ``omr_adc_sequencer.sv:36``
     - const_step
     - ``crossing_d = tick ? '0 : crossing_q + 16'd1;``

       ``crossing_d = tick ? '0 : crossing_q + 16'd2;``
     - adc_sequencer
     - killed (check)
   * - M12
     - adc_sequencer
     - control
     - ``omr_adc_sequencer.sv:72``
     - const_step
     - ``due_d = 1'b0;``

       ``due_d = 1'b1;``
     - adc_sequencer
     - killed (check)
   * - M13
     - formatter
     - data
     - ``omr_bit_packer.sv:55``
     - and_or
     - ``assign block_o.payload = (full || flush) ? acc_q[ACC_W-1-:BLOCK_W] :``

       ``assign block_o.payload = (full && flush) ? acc_q[ACC_W-1-:BLOCK_W] :``
     - formatter
     - killed (check)
   * - M14
     - cmd_decoder
     - control
     - ``omr_cmd_decoder.sv:298``
     - invert_if
     - ``if (progress_q.cmd == REG_NONE) begin``

       ``if (!(progress_q.cmd == REG_NONE)) begin``
     - cmd_decoder
     - killed (check)
   * - M15
     - cmd_decoder
     - control
     - ``omr_cmd_decoder.sv:312``
     - invert_if
     - ``if (progress_q.addressed) begin``

       ``if (!(progress_q.addressed)) begin``
     - cmd_decoder
     - killed (check)
   * - M16
     - merge_tree
     - control
     - ``omr_eoc_fifo.sv:174``
     - invert_if
     - ``if (push) begin``

       ``if (!(push)) begin``
     - merge_tree
     - killed (check)
   * - M17
     - event_builder
     - control
     - ``omr_event_builder.sv:170``
     - invert_if
     - ``end else if (take_desc) begin``

       ``end else if (!(take_desc)) begin``
     - event_builder
     - killed (check)
   * - M18
     - event_builder
     - data
     - ``omr_event_builder.sv:224``
     - eq_ne
     - ``assign room_one = (event_limit_i == '0) || (trailer_q.count < event_limit_i);``

       ``assign room_one = (event_limit_i != '0) || (trailer_q.count < event_limit_i);``
     - event_builder
     - killed (assertion)
   * - M19
     - event_builder
     - control
     - ``omr_event_builder.sv:312``
     - invert_if
     - ``if (push_ready) begin``

       ``if (!(push_ready)) begin``
     - event_builder
     - killed (check)
   * - M20
     - event_builder
     - data
     - ``omr_event_builder.sv:367``
     - const_step
     - ``trailer_d.timeout = 1'b1;``

       ``trailer_d.timeout = 1'b0;``
     - event_builder
     - killed (assertion)
   * - M21
     - trigger_manager
     - control
     - ``omr_event_fifo.sv:52``
     - add_sub
     - ``pointers_d.write_ptr = pointers_q.write_ptr + 1'b1;``

       ``pointers_d.write_ptr = pointers_q.write_ptr - 1'b1;``
     - trigger_manager
     - killed (assertion)
   * - M22
     - formatter
     - data
     - ``omr_formatter.sv:157``
     - and_or
     - ``assign pick_status = status_pending_q && (!readback_valid || status_turn_q);``

       ``assign pick_status = status_pending_q || (!readback_valid || status_turn_q);``
     - formatter
     - killed (assertion)
   * - M23
     - global_regs
     - control
     - ``omr_global_regs.sv:185``
     - invert_if
     - ``if (request_q.data < REG_DATA_W'(MIN_LATENCY)) begin``

       ``if (!(request_q.data < REG_DATA_W'(MIN_LATENCY))) begin``
     - global_regs
     - killed (assertion)
   * - M24
     - global_regs
     - data
     - ``omr_global_regs.sv:391``
     - bit_index
     - ``read_defined[1][index] = 1'b1;``

       ``read_defined[0][index] = 1'b1;``
     - global_regs
     - killed (check)
   * - M25
     - global_regs
     - data
     - ``omr_global_regs.sv:401``
     - bit_index
     - ``read_table[2][REG_LOSS_HI[3:0]] = loss_value[31:16];``

       ``read_table[1][REG_LOSS_HI[3:0]] = loss_value[31:16];``
     - global_regs
     - killed (check)
   * - M26
     - lanes
     - control
     - ``omr_lanes.sv:41``
     - swap_ternary
     - ``phase_q <= bx_strobe_i ? '0 : phase_q + 1'b1;``

       ``phase_q <= bx_strobe_i ? phase_q + 1'b1 : '0;``
     - lanes
     - killed (assertion)
   * - M27
     - formatter
     - control
     - ``omr_record_coder.sv:125``
     - add_sub
     - ``assign count_next = count_q + COUNT_W'(beat_i.valid[0]) + COUNT_W'(beat_i.valid[1]);``

       ``assign count_next = count_q + COUNT_W'(beat_i.valid[0]) - COUNT_W'(beat_i.valid[1]);``
     - formatter
     - killed (assertion)
   * - M28
     - formatter
     - control
     - ``omr_record_coder.sv:203``
     - invert_if
     - ``if (take_beat) begin``

       ``if (!(take_beat)) begin``
     - formatter
     - killed (check)
   * - M29
     - trigger_manager
     - control
     - ``omr_trigger_manager.sv:337``
     - and_or
     - ``assign open_new  = issue && nearly_full && !extend && !fifo_full;``

       ``assign open_new  = issue && nearly_full && !extend || !fifo_full;``
     - trigger_manager
     - killed (check)
   * - M30
     - trigger_manager
     - data
     - ``omr_trigger_manager.sv:342``
     - and_or
     - ``assign l1id_base = (close && command_q.ecr) ? '0 : l1id_q;``

       ``assign l1id_base = (close || command_q.ecr) ? '0 : l1id_q;``
     - trigger_manager
     - killed (check)
   * - M31
     - formatter
     - data
     - ``omr_formatter.sv:172``
     - const_step
     - ``4'h0``

       ``4'h1``
     - formatter
     - killed (check)
   * - M32
     - global_regs
     - control
     - ``omr_global_regs.sv:504``
     - eq_ne
     - ``assign readback_valid_o = (queue_value.count != '0);``

       ``assign readback_valid_o = (queue_value.count == '0);``
     - global_regs
     - killed (check)
   * - M33
     - merge_tree
     - data
     - ``omr_merge_slice.sv:34``
     - bit_index
     - ``tag: {in_i.word[1].tag, in_i.word[0].tag},``

       ``tag: {in_i.word[1].tag, in_i.word[1].tag},``
     - merge_slice
     - killed (check)
   * - M34
     - merge_tree
     - data
     - ``omr_merge_slice.sv:62``
     - bit_index
     - ``out_o.word[1].token = out_guard.token[1];``

       ``out_o.word[0].token = out_guard.token[1];``
     - merge_slice
     - killed (check)
   * - M35
     - strip
     - data
     - ``omr_strip.sv:191``
     - bit_index
     - ``assign side_seu[side]  = hop_seu[0];``

       ``assign side_seu[side]  = hop_seu[1];``
     - strip
     - killed (check)
   * - M36
     - strip
     - data
     - ``omr_strip.sv:195``
     - and_or
     - ``assign seu_o        = (|side_seu) || delay_corrected;``

       ``assign seu_o        = (|side_seu) && delay_corrected;``
     - strip
     - killed (check)
   * - M37
     - strip
     - data
     - ``omr_strip_station.sv:80``
     - and_or
     - ``seu_q  <= (|column_seu_i) || outer_seu_i || flush_corrected;``

       ``seu_q  <= (|column_seu_i) || outer_seu_i && flush_corrected;``
     - strip
     - killed (check)
   * - M38
     - strip
     - data
     - ``omr_loss_sum.sv:20``
     - add_sub
     - ``assign sum = {1'b0, left_i} + {1'b0, right_i};``

       ``assign sum = {1'b0, left_i} - {1'b0, right_i};``
     - strip
     - killed (assertion)
   * - M39
     - merge_tree
     - data
     - ``omr_merge_tree.sv:140``
     - bit_index
     - ``assign left_seu[0]      = '0;``

       ``assign left_seu[1]      = '0;``
     - merge_tree
     - killed (check)
   * - M40
     - merge_tree
     - control
     - ``omr_merge_tree.sv:144``
     - bit_index
     - ``assign link_ready[RIGHT] = right_ready[0];``

       ``assign link_ready[RIGHT] = right_ready[1];``
     - merge_tree
     - killed (assertion)

Targeted rows run
~~~~~~~~~~~~~~~~~

T03 and T05 have left the table. T08 and T09 were run on their own
(``scripts/mutants_run.sh T08 T09 M01 M03``) and were killed, together with
the drawn rows M01 and M03, whose lines moved to 201 and 127. T10, the loss
fault of T05 on the new RTL, was killed by the assertion ``a_loss_exact`` of
the strip. T06 reads as before at line 167 of the periphery and was not run
again, because the build of the chip around it was terminated (signal 15)
while the machine was short of memory. Its result is the one of the last
``.ci/run``.

.. list-table::
   :header-rows: 1
   :widths: 5 10 7 18 9 31 10 10

   * - ID
     - Unit
     - Kind
     - Line
     - Operator
     - Change
     - Test
     - Result
   * - T01
     - sampler
     - data
     - ``omr_pixel_sampler.sv:37``
     - stage_source
     - ``second_q <= first_q;``

       ``second_q <= d_i;``
     - wrappers
     - killed (check)
   * - T02
     - pixel_region
     - control
     - ``omr_pixel_region.sv:64``
     - stage_phase
     - ``second_en_q <= bcast_i.sample_strobe;``

       ``second_en_q <= bcast_i.bx_strobe;``
     - pixel_region
     - killed (assertion)
   * - T04
     - merge_tree
     - control
     - ``omr_eoc_fifo.sv:130``
     - ready_late
     - ``state_d.ready     = push ? ready_pushed : ready_popped;``

       ``state_d.ready     = (fill_q != FILL_W'(DEPTH));``
     - merge_tree
     - killed (assertion)
   * - T06
     - periphery
     - control
     - ``omr_periphery.sv:167``
     - bypass
     - ``.lost_i           (matrix_q.lost),``

       ``.lost_i           (lost_i),``
     - top_buffer_fill
     - weakness: equivalent in function: the matrix holds lost_o through each crossing (a_lost_held in tb_top), so the ring reads the same bit in phase 7 with or without the boundary register, which serves only the timing budget of the column interface and which eqy cannot prove on the periphery alone
   * - T07
     - sampler
     - control
     - ``omr_pixel_sampler.sv:36``
     - stage_phase
     - ``end else if (second_en_i) begin``

       ``end else if (first_en_i) begin``
     - pixel_region
     - killed (check)
   * - T08
     - column
     - control
     - ``omr_column_stage.sv:38``
     - ready_held
     - ``assign up_ready_o = !hold_i && skid_ready;``

       ``assign up_ready_o = skid_ready;``
     - column
     - killed (check)
   * - T09
     - column
     - control
     - ``omr_column_stage.sv:39``
     - take_full
     - ``assign token_take_o = up_valid_i && up_word_i.token && up_ready_o;``

       ``assign token_take_o = up_valid_i && up_word_i.token && !hold_i;``
     - column
     - killed (check)
   * - T10
     - strip
     - data
     - ``omr_strip.sv:165``
     - drop_column
     - ``lost_q <= col_lost_i[FIRST+:COUNT];``

       ``lost_q <= col_lost_i[FIRST+:COUNT] & ~((COUNT*LOSS_W)'(FIRST + COUNT == CORE_COLS ? 2 ** LOSS_W - 1 : 0) << (COUNT - 1) * LOSS_W);``
     - strip
     - killed (assertion)
