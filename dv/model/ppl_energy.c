#include "ppl_model.h"

/* CAP (Q0.32 F) times ADC_LSB squared (Q0.64 V^2) is Q0.96, half of it in 2^-40 J a shift of 57 */
#define ENERGY_SHIFT 57
#define ENERGY_UNITS_PER_JOULE 1099511627776.0
#define Q32 4294967296.0
#define ENERGY_TOLERANCE 0.0025
#define ENERGY_MAX 0xffffffffffffull

static long long squares_apart(int vmin_code, int code)
{
  return (long long)code * code - (long long)vmin_code * vmin_code;
}

double ppl_energy_joules(double cap_farads, double lsb_volts, int vmin_code, int code)
{
  if (code <= vmin_code) {
    return 0.0;
  }
  return 0.5 * cap_farads * lsb_volts * lsb_volts * (double)squares_apart(vmin_code, code);
}

double ppl_energy_reg_joules(unsigned cap_q32, unsigned lsb_q32, int vmin_code, int code)
{
  return ppl_energy_joules((double)cap_q32 / Q32, (double)lsb_q32 / Q32, vmin_code, code);
}

static void multiply_wide(unsigned long long x, unsigned long long y, unsigned long long *high,
                          unsigned long long *low)
{
  unsigned long long x0 = x & 0xffffffffull;
  unsigned long long x1 = x >> 32;
  unsigned long long y0 = y & 0xffffffffull;
  unsigned long long y1 = y >> 32;
  unsigned long long p00 = x0 * y0;
  unsigned long long p01 = x0 * y1;
  unsigned long long p10 = x1 * y0;
  unsigned long long p11 = x1 * y1;
  unsigned long long middle = (p00 >> 32) + (p01 & 0xffffffffull) + (p10 & 0xffffffffull);
  *low = (p00 & 0xffffffffull) | (middle << 32);
  *high = p11 + (p01 >> 32) + (p10 >> 32) + (middle >> 32);
}

/* exact floor of the register-encoded energy, all ones past 48 bits */
unsigned long long ppl_energy_units(unsigned cap_q32, unsigned lsb_q32, int vmin_code, int code)
{
  unsigned long long high;
  unsigned long long low;
  if (code <= vmin_code) {
    return 0;
  }
  multiply_wide((unsigned long long)lsb_q32 * lsb_q32,
                (unsigned long long)cap_q32 * (unsigned long long)squares_apart(vmin_code, code),
                &high, &low);
  if (high >> ENERGY_SHIFT) {
    return ENERGY_MAX;
  }
  high = (high << (64 - ENERGY_SHIFT)) | (low >> ENERGY_SHIFT);
  return high > ENERGY_MAX ? ENERGY_MAX : high;
}

int ppl_energy_check(unsigned long long estimate, unsigned cap_q32, unsigned lsb_q32,
                     int vmin_code, int code)
{
  double reference =
      ppl_energy_reg_joules(cap_q32, lsb_q32, vmin_code, code) * ENERGY_UNITS_PER_JOULE;
  unsigned long long exact = ppl_energy_units(cap_q32, lsb_q32, vmin_code, code);
  if (estimate > exact) {
    return PPL_NRG_ABOVE;
  }
  if (exact == ENERGY_MAX) {
    return estimate == ENERGY_MAX ? PPL_NRG_OK : PPL_NRG_LOW;
  }
  if ((double)estimate < reference * (1.0 - ENERGY_TOLERANCE)) {
    return PPL_NRG_LOW;
  }
  return PPL_NRG_OK;
}

double ppl_energy_error(unsigned long long estimate, unsigned cap_q32, unsigned lsb_q32,
                        int vmin_code, int code)
{
  double reference =
      ppl_energy_reg_joules(cap_q32, lsb_q32, vmin_code, code) * ENERGY_UNITS_PER_JOULE;
  if (reference == 0.0) {
    return estimate ? 1.0 : 0.0;
  }
  return (reference - (double)estimate) / reference;
}

double ppl_cap_measured(double current_amps, double seconds, double volts_high, double volts_low)
{
  return current_amps * seconds / (volts_high - volts_low);
}

/* admission: the ceiling, the fixed terms of the debt and the cost of one host write, all in 2^-40 J */
#define RECORDS_PER_LOG_PAGE 4092u

unsigned long long ppl_nrg_ceiling(unsigned long long estimate, unsigned headroom)
{
  return (estimate * (unsigned long long)(headroom & 0xffffu)) >> 16;
}

static unsigned long long stripe_cost(unsigned tlc_prog, unsigned slc_prog)
{
  return tlc_prog > slc_prog ? tlc_prog : slc_prog;
}

static unsigned long long pages_for(unsigned long long count, unsigned long long per_page)
{
  return (count + per_page - 1) / per_page;
}

unsigned long long ppl_nrg_fixed_debt(unsigned tlc_prog, unsigned slc_prog, unsigned log_page,
                                      unsigned fixed)
{
  return 256ull * ((unsigned long long)fixed + 2 * stripe_cost(tlc_prog, slc_prog) + log_page);
}

/* a write to a stream holding `buffered` admitted units while `records` are expected */
unsigned long long ppl_nrg_write_cost(unsigned tlc_prog, unsigned slc_prog, unsigned log_page,
                                      unsigned buffered, unsigned records)
{
  unsigned long long stripes = pages_for(buffered + 1ull, 16) - pages_for(buffered, 16);
  unsigned long long pages =
      pages_for(records + 1ull, RECORDS_PER_LOG_PAGE) - pages_for(records, RECORDS_PER_LOG_PAGE);
  return 256ull * (stripes * stripe_cost(tlc_prog, slc_prog) + pages * log_page);
}

int ppl_nrg_admits(unsigned long long debt, unsigned long long cost, unsigned long long ceiling)
{
  return debt + cost <= ceiling;
}
