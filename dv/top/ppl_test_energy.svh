// the estimator at every ADC code against the model, read through ESTIMATE
class ppl_test_energy_estimate extends ppl_test;
  localparam int SETS = 3;
  real caps [SETS] = '{4.7e-3, 0.94e-3, 20.0e-3};
  real lsbs [SETS] = '{0.01, 0.0089, 0.0025};
  int  vmins[SETS] = '{2000, 0, 2900};

  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    real worst = 0.0;
    int  above = 0;
    int  low = 0;
    cfg.adc_period = 1;
    env.cycles(4);
    env.reg_write(ADC_WINDOW, 1);
    for (int set = 0; set < SETS; set++) begin
      int unsigned cap = cfg.q32(caps[set]);
      int unsigned lsb = cfg.q32(lsbs[set]);
      env.reg_write(CAP, cap);
      env.reg_write(ADC_LSB, lsb);
      env.reg_write(VMIN, vmins[set]);
      for (int code = 0; code < 4096; code++) begin
        longint unsigned estimate;
        real error;
        int result;
        env.cap.forced_code = code;

        // the sample lands next cycle and ESTIMATE follows within 8 more
        env.cycles(10);
        env.reg_read64(ESTIMATE_LO, estimate);
        result = ppl_energy_check(estimate, cap, lsb, vmins[set], code);
        error  = ppl_energy_error(estimate, cap, lsb, vmins[set], code);
        if (error > worst) begin
          worst = error;
        end
        if (result != 0) begin
          if (result == 1) begin
            above++;
          end else begin
            low++;
          end
          ppl_tb_report::error($sformatf(
                               "set %0d code %0d: ESTIMATE %0d, exact floor %0d, result %0d",
                               set,
                               code,
                               estimate,
                               ppl_energy_units(
                                   cap, lsb, vmins[set], code
                               ),
                               result
                               ));
        end
        ppl_tb_report::checks++;
      end
    end
    ppl_tb_report::info($sformatf(
                        "estimator: %0d codes above the model, %0d more than 0.25%% low, worst shortfall %g",
                        above,
                        low,
                        worst
                        ));
  endtask
endclass
