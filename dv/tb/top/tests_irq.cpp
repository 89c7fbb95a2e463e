#include <cstdio>

#include "tests_common.h"

namespace tb {

// Scenario tests whose events raise the interrupt bits checked below.
void run_parity(Harness& h, bool fail_reload);
void test_track_blockage(Harness& h);
void test_acq_confirm_track(Harness& h);

namespace {

constexpr uint16_t kIrqStatus = 0x020;
constexpr uint32_t kIrqReloadFailed = 1u << 7;
constexpr uint32_t kIrqTrack = 1u << 13;
constexpr uint32_t kIrqLockLost = 1u << 14;
constexpr uint32_t kIrqTaskDone = 1u << 15;
constexpr uint32_t kErrReloadFailed = 1u << 4;

// The scenarios never clear IRQ_STATUS, so the sticky bits show what fired during the run.
uint32_t report(Harness& h, const char* name) {
  const uint32_t status = h.lite_read_ok(kIrqStatus);
  std::printf("%s: IRQ_STATUS 0x%04x ERR_STATUS 0x%02x\n", name, status, h.lite_read_ok(kErrStatus));
  return status;
}

// The reload after the parity error meets an error response and fails.
void test_irq_reload(Harness& h) {
  run_parity(h, true);
  h.expect(report(h, "failing reload") & kIrqReloadFailed, "IRQ_STATUS bit 7 after a failed reload");
  h.expect(h.lite_read_ok(kErrStatus) & kErrReloadFailed, "ERR_STATUS bit 4 after a failed reload");
}

// Every channel of the blockage scenario tracks, loses lock and ends in LOST.
void test_irq_lock_lost(Harness& h) {
  test_track_blockage(h);
  const uint32_t status = report(h, "blockage");
  h.expect(status & kIrqTrack, "IRQ_STATUS bit 13 from EV_TRACK");
  h.expect(status & kIrqLockLost, "IRQ_STATUS bit 14 from the loss of lock");
  h.expect_eq(status & (kIrqTaskDone | kIrqReloadFailed), 0, "no verification task or reload in a tracking run");
}

// The confirmation task of the job reports EV_CONFIRM through the event ring.
void test_irq_task_done(Harness& h) {
  test_acq_confirm_track(h);
  const uint32_t status = report(h, "confirmation");
  h.expect(status & kIrqTaskDone, "IRQ_STATUS bit 15 from EV_CONFIRM");
  h.expect_eq(status & kIrqReloadFailed, 0, "no reload in an acquisition run");
}

const TestRegistrar kIrqReloadTest("irq_reload", test_irq_reload);
const TestRegistrar kIrqLockLostTest("irq_lock_lost", test_irq_lock_lost);
const TestRegistrar kIrqTaskDoneTest("irq_task_done", test_irq_task_done);

}  // namespace

}  // namespace tb
