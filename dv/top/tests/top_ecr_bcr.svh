  task automatic test_ecr_bcr();
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, 200);
    write_reg(REG_STATUS_PERIOD, 100);
    env.sensor.density = 0.00094;
    env.sensor.random_on = 1;
    env.trigger_rate = 1.0 / 10.0;
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
    wait_crossings(250);
    for (int i = 0; i < 14; i++) begin
      case (i % 5)
        0: env.source.push(frame_typed(TI_ECR, int'(urand(32))));
        1: env.source.push(frame_typed(TI_BCR, int'(urand(32))));
        2: begin
          env.source.push(frame_typed(TI_ECR, 0));
          env.source.push(frame_typed(TI_BCR, 0));
        end
        3: begin
          env.source.push(frame_typed(TI_BCR, 5));
          env.source.push(frame_typed(TI_ECR, 5));
          env.source.push(frame_typed(TI_ECR, 6));
        end
        default: begin
          env.source.push(frame_typed(TI_BCR, 1));
          env.source.push_read(REG_BCID);
          env.source.push_read(REG_L1ID);
        end
      endcase
      wait_crossings(urand_between(20, 140));
    end
    env.random_triggers = 0;
    wait_crossings(220);
    env.sensor.random_on = 0;
    read_counters();
    drain();
    omr_log::check(env.model.ecr_count >= 8 && env.model.bcr_count >= 8, "ECR or BCR missing");
    finish_test(100);
  endtask
