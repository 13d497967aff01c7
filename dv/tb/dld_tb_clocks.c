// ============================================================================
// dld_tb_clocks.c : core and tuner clocks of the top-level harness
// ============================================================================

#include <math.h>
#include <stddef.h>
#include <stdint.h>

#include "vpi_user.h"

// ============================================================================
// Periods in ps
// ============================================================================
#define CORE_LOW_PS    826
#define CORE_HIGH_PS   827
#define ADC_NOMINAL_PS (1.0e6 / 30.24)
#define ADC_START_PS   500

static vpiHandle core_clk;
static vpiHandle adc_clk;
static vpiHandle adc_ppm_milli;
static int       core_level;
static int       adc_level;
static double    adc_edge_ps;

// ============================================================================
// Helpers
// ============================================================================
static uint64_t now_ps(void) {
  s_vpi_time time = {.type = vpiSimTime};
  vpi_get_time(NULL, &time);
  return ((uint64_t)time.high << 32) | time.low;
}

static void drive(vpiHandle signal, int level) {
  s_vpi_value value = {.format = vpiIntVal, .value.integer = level};
  vpi_put_value(signal, &value, NULL, vpiNoDelay);
}

static void call_after(uint64_t delay_ps, PLI_INT32 (*routine)(p_cb_data)) {
  s_vpi_time  time = {.type = vpiSimTime, .high = (PLI_UINT32)(delay_ps >> 32),
                      .low = (PLI_UINT32)delay_ps};
  s_cb_data   data = {.reason = cbAfterDelay, .cb_rtn = routine, .time = &time};
  vpiHandle   callback = vpi_register_cb(&data);
  vpi_release_handle(callback);
}

// ============================================================================
// Core clock, 1,653 ps split into 826 low and 827 high
// ============================================================================
static PLI_INT32 core_edge(p_cb_data data) {
  (void)data;
  core_level ^= 1;
  drive(core_clk, core_level);
  call_after(core_level ? CORE_HIGH_PS : CORE_LOW_PS, core_edge);
  return 0;
}

// ============================================================================
// Tuner clock
// ============================================================================
// Edges are placed on absolute times so that rounding never drifts. The half
// period follows adc_ppm_milli (0.001 ppm, positive is fast) at every edge.
static PLI_INT32 adc_edge(p_cb_data data);

static void adc_schedule(void) {
  s_vpi_value value = {.format = vpiIntVal};
  vpi_get_value(adc_ppm_milli, &value);
  double ppm = value.value.integer * 1.0e-3;
  adc_edge_ps += ADC_NOMINAL_PS / (1.0 + ppm * 1.0e-6) / 2.0;
  call_after((uint64_t)llround(adc_edge_ps) - now_ps(), adc_edge);
}

static PLI_INT32 adc_first(p_cb_data data) {
  (void)data;
  adc_schedule();
  return 0;
}

static PLI_INT32 adc_edge(p_cb_data data) {
  (void)data;
  adc_level ^= 1;
  drive(adc_clk, adc_level);
  adc_schedule();
  return 0;
}

// ============================================================================
// Start
// ============================================================================
static PLI_INT32 start(p_cb_data data) {
  (void)data;
  core_clk      = vpi_handle_by_name("dld_tb.clk", NULL);
  adc_clk       = vpi_handle_by_name("dld_tb.adc_clk", NULL);
  adc_ppm_milli = vpi_handle_by_name("dld_tb.adc_ppm_milli", NULL);
  if (!core_clk || !adc_clk || !adc_ppm_milli) {
    vpi_printf("ERROR: dld_tb_clocks: the clock ports of dld_tb are not found\n");
    vpi_control(vpiFinish, 1);
    return 0;
  }

  core_level  = 0;
  adc_level   = 0;
  adc_edge_ps = ADC_START_PS;
  drive(core_clk, 0);
  drive(adc_clk, 0);
  call_after(CORE_LOW_PS, core_edge);
  call_after(ADC_START_PS, adc_first);
  return 0;
}

// Entry named in GPI_USERS
void dld_tb_clocks_entry(void) {
  s_cb_data data = {.reason = cbStartOfSimulation, .cb_rtn = start};
  vpiHandle callback = vpi_register_cb(&data);
  vpi_release_handle(callback);
}
