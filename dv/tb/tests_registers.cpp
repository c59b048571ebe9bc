#include <cstdio>
#include <vector>

#include "common.h"
#include "downlink.h"

using namespace tb;

namespace {

struct RegisterValue {
  uint32_t address;
  uint32_t value;
  const char* name;
};

std::vector<RegisterValue> reset_values(Harness& h) {
  const ilm::Config& cfg = h.config();
  return {
      {ILM_REG_ID, ILM_ID_VALUE, "ID"},
      {ILM_REG_CONFIG, ilm_config(cfg.ports, cfg.layers, cfg.prbs, cfg.ues, cfg.qr_lanes), "CONFIG"},
      {ILM_REG_CTRL, 0, "CTRL"},
      {ILM_REG_STATUS, ILM_STATUS_RESET, "STATUS"},
      {ILM_REG_IRQ_STATUS, 0, "IRQ_STATUS"},
      {ILM_REG_IRQ_ENABLE, 0, "IRQ_ENABLE"},
      {ILM_REG_DEADLINE, ILM_DEADLINE_RESET, "DEADLINE"},
      {ILM_REG_IDLE_TIMEOUT, ILM_IDLE_TIMEOUT_RESET, "IDLE_TIMEOUT"},
      {ILM_REG_MAL_INFO, 0, "MAL_INFO"},
      {ILM_REG_LATE_TAG, 0, "LATE_TAG"},
      {ILM_REG_LAST_TAG, 0, "LAST_TAG"},
      {ILM_REG_FRAMING_INFO, 0, "FRAMING_INFO"},
      {ILM_REG_SFA_SAT, 0, "SFA_SAT"},
      {ILM_REG_LLR_CLIP, 0, "LLR_CLIP"},
      {ILM_REG_TX_CLIP, 0, "TX_CLIP"},
      {ILM_REG_WEIGHT_SAT, 0, "WEIGHT_SAT"},
      {ILM_REG_PAGE_TAGS, 0, "PAGE_TAGS"},
      {ILM_REG_DETECT_SAT, 0, "DETECT_SAT"},
  };
}

std::vector<RegisterValue> page_reset_values() {
  std::vector<RegisterValue> values = {
      {ILM_REG_SYMBOL_MAP, 0, "SYMBOL_MAP"},
      {ILM_REG_GROUP_SIZE, 0, "GROUP_SIZE"},
      {ILM_REG_SIGMA, 0, "SIGMA"},
      {ILM_REG_ALPHA, 0, "ALPHA"},
      {ILM_REG_LLR_SCALE, ILM_LLR_SCALE_RESET, "LLR_SCALE"},
      {ILM_REG_DL_SCALE, ILM_DL_SCALE_RESET, "DL_SCALE"},
      {ILM_REG_POWER_LIMIT, ILM_POWER_LIMIT_RESET, "POWER_LIMIT"},
  };
  for (uint32_t n = 0; n < ILM_NUM_DESC; ++n) {
    values.push_back({ILM_REG_DESC_LO(n), 0, "DESC_LO"});
    values.push_back({ILM_REG_DESC_HI(n), 0, "DESC_HI"});
  }
  return values;
}

void expect_page_reset(Harness& h, const std::string& what) {
  for (const RegisterValue& reg : page_reset_values()) h.expect_register(reg.address, reg.value, what + " " + reg.name);
}

void restore_page(Harness& h) {
  for (const RegisterValue& reg : page_reset_values()) h.write(reg.address, reg.value);
}

uint32_t status_word(uint32_t p0, uint32_t p1, uint32_t p2, int write_page, bool active, bool pending,
                     int active_tag, int pending_tag) {
  uint32_t word = p0 | (p1 << 2) | (p2 << 4);
  if (write_page >= 0) word |= (uint32_t(write_page) << ILM_STATUS_WRITE_PAGE_SHIFT) | ILM_STATUS_WRITE_PAGE_VALID;
  if (active) word |= ILM_STATUS_ACTIVE_VALID | (uint32_t(active_tag) << ILM_STATUS_ACTIVE_TAG_SHIFT);
  if (pending) word |= ILM_STATUS_PENDING_VALID | (uint32_t(pending_tag) << ILM_STATUS_PENDING_TAG_SHIFT);
  return word;
}

// fields of STATUS that the document defines in this state
uint32_t status_mask(uint32_t expected) {
  uint32_t mask = 0x3f | ILM_STATUS_WRITE_PAGE_VALID | ILM_STATUS_ACTIVE_VALID | ILM_STATUS_PENDING_VALID;
  if (expected & ILM_STATUS_WRITE_PAGE_VALID) mask |= ILM_STATUS_WRITE_PAGE_MASK;
  if (expected & ILM_STATUS_ACTIVE_VALID) mask |= ILM_STATUS_ACTIVE_TAG_MASK;
  if (expected & ILM_STATUS_PENDING_VALID) mask |= ILM_STATUS_PENDING_TAG_MASK;
  return mask;
}

uint32_t model_status_word(Harness& h) {
  const ilm::Status s = h.model().status();
  return status_word(uint32_t(s.page_state[0]), uint32_t(s.page_state[1]), uint32_t(s.page_state[2]),
                     s.write_page_valid ? s.write_page : -1, s.active, s.pending, s.active_tag, s.pending_tag);
}

void expect_status(Harness& h, uint32_t expected, const std::string& what) {
  const uint32_t mask = status_mask(expected);
  // a model difference is only logged, because the model has no clock and its page states may lag
  const uint32_t model = model_status_word(h);
  if ((model & mask) != expected) {
    char text[160];
    std::snprintf(text, sizeof text, ": model STATUS 0x%08x, the test expects 0x%08x", model & mask, expected);
    h.log("note: " + what + text);
  }
  const uint32_t seen = h.read(ILM_REG_STATUS);
  if ((seen & mask) != expected) {
    char text[160];
    std::snprintf(text, sizeof text, ": STATUS 0x%08x (defined fields 0x%08x), expected 0x%08x", seen, seen & mask,
                  expected);
    h.fail(what + text);
  }
}

SlotSpec small_slot(int ue, int prb_start, int prb_count, int layers, int code) {
  SlotSpec spec = spec_with(uplink_map(2, 2), ILM_GROUP_SIZE_1);
  add_ue(spec, ue, uplink_ue(prb_start, prb_count, layers, code));
  spec.snr_db = 36;
  return spec;
}

}  // namespace

ILM_TEST(register_access) {
  for (const RegisterValue& reg : reset_values(h)) h.expect_register(reg.address, reg.value, std::string("reset ") + reg.name);
  expect_page_reset(h, "reset");

  // unlisted addresses
  for (uint32_t address : {0x04Cu, 0x07Cu, 0x09Cu, 0x0A0u, 0x0FCu, 0x180u, 0x200u, 0x7FCu, 0xFFCu}) {
    if (h.read(address, true) != 0) h.fail("read of unlisted address returned nonzero data");
    h.write(address, 0xffffffffu, 0xf, true);
  }

  // partial strobes change nothing
  for (uint8_t strobe = 0; strobe < 0xf; ++strobe) {
    h.write(ILM_REG_IRQ_ENABLE, ILM_IRQ_ALL, strobe, true);
    h.write(ILM_REG_SYMBOL_MAP, 0x0aaaaaaa, strobe, true);
    h.write(ILM_REG_CTRL, ILM_CTRL_COMMIT, strobe, true);
  }
  h.expect_register(ILM_REG_IRQ_ENABLE, 0, "IRQ_ENABLE after partial-strobe writes");
  h.expect_register(ILM_REG_SYMBOL_MAP, 0, "SYMBOL_MAP after partial-strobe writes");
  h.expect_register(ILM_REG_LAST_TAG, 0, "LAST_TAG after partial-strobe commits");
  h.expect_register(ILM_REG_STATUS, ILM_STATUS_RESET, "STATUS after partial-strobe commits");

  // read-only registers ignore writes
  for (const RegisterValue& reg : reset_values(h)) {
    if (reg.address == ILM_REG_CTRL || reg.address == ILM_REG_IRQ_STATUS || reg.address == ILM_REG_IRQ_ENABLE ||
        reg.address == ILM_REG_DEADLINE || reg.address == ILM_REG_IDLE_TIMEOUT ||
        (reg.address >= ILM_REG_SFA_SAT && reg.address <= ILM_REG_WEIGHT_SAT))
      continue;
    h.write(reg.address, ~reg.value);
    h.expect_register(reg.address, reg.value, std::string("read-only ") + reg.name + " after a write");
  }
  h.write(ILM_REG_CTRL, 0);
  h.expect_register(ILM_REG_CTRL, 0, "CTRL");
  h.expect_register(ILM_REG_LAST_TAG, 0, "LAST_TAG after a CTRL write of zero");

  // unused bits read as zero
  const RegisterValue masks[] = {
      {ILM_REG_IRQ_ENABLE, ILM_IRQ_ALL, "IRQ_ENABLE"},
      {ILM_REG_DEADLINE, ILM_DEADLINE_MASK, "DEADLINE"},
      {ILM_REG_IDLE_TIMEOUT, ILM_IDLE_TIMEOUT_MASK, "IDLE_TIMEOUT"},
      {ILM_REG_SYMBOL_MAP, ILM_SYMBOL_MAP_MASK_ALL, "SYMBOL_MAP"},
      {ILM_REG_GROUP_SIZE, ILM_GROUP_SIZE_MASK, "GROUP_SIZE"},
      {ILM_REG_SIGMA, ILM_SIGMA_MANT_MASK | ILM_SIGMA_EXP_MASK, "SIGMA"},
      {ILM_REG_ALPHA, ILM_ALPHA_MANT_MASK | ILM_ALPHA_EXP_MASK, "ALPHA"},
      {ILM_REG_LLR_SCALE, ILM_LLR_SCALE_MASK, "LLR_SCALE"},
      {ILM_REG_DL_SCALE, ILM_DL_SCALE_MASK, "DL_SCALE"},
      {ILM_REG_POWER_LIMIT, ILM_POWER_LIMIT_MASK, "POWER_LIMIT"},
      {ILM_REG_DESC_LO(0), ILM_DESC_LO_MASK, "DESC_LO[0]"},
      {ILM_REG_DESC_HI(0), 0xffffffffu, "DESC_HI[0]"},
      {ILM_REG_DESC_LO(15), ILM_DESC_LO_MASK, "DESC_LO[15]"},
      {ILM_REG_DESC_HI(15), 0xffffffffu, "DESC_HI[15]"},
  };
  for (const RegisterValue& reg : masks) {
    h.write(reg.address, 0xffffffffu);
    h.expect_register(reg.address, reg.value, std::string(reg.name) + " written with ones");
    h.write(reg.address, 0);
    h.expect_register(reg.address, 0, std::string(reg.name) + " written with zero");
  }
  h.write(ILM_REG_DEADLINE, ILM_DEADLINE_RESET);
  h.write(ILM_REG_IDLE_TIMEOUT, ILM_IDLE_TIMEOUT_RESET);
  restore_page(h);
  expect_page_reset(h, "restored");
}

// every page register holds its own value while the others are written
ILM_TEST(register_page_crosstalk) {
  std::vector<RegisterValue> fields = {
      {ILM_REG_POWER_LIMIT, ILM_POWER_LIMIT_MASK, "POWER_LIMIT"},
      {ILM_REG_GROUP_SIZE, ILM_GROUP_SIZE_MASK, "GROUP_SIZE"},
      {ILM_REG_SIGMA, ILM_SIGMA_MANT_MASK | ILM_SIGMA_EXP_MASK, "SIGMA"},
      {ILM_REG_ALPHA, ILM_ALPHA_MANT_MASK | ILM_ALPHA_EXP_MASK, "ALPHA"},
      {ILM_REG_LLR_SCALE, ILM_LLR_SCALE_MASK, "LLR_SCALE"},
      {ILM_REG_DL_SCALE, ILM_DL_SCALE_MASK, "DL_SCALE"},
      {ILM_REG_SYMBOL_MAP, ILM_SYMBOL_MAP_MASK_ALL, "SYMBOL_MAP"},
  };
  for (uint32_t n = 0; n < ILM_NUM_DESC; ++n) {
    fields.push_back({ILM_REG_DESC_LO(n), ILM_DESC_LO_MASK, "DESC_LO"});
    fields.push_back({ILM_REG_DESC_HI(n), 0xffffffffu, "DESC_HI"});
  }

  // two passes with complementary patterns, each written whole before any read
  for (uint32_t pass = 0; pass < 2; ++pass) {
    std::vector<uint32_t> written;
    for (size_t i = 0; i < fields.size(); ++i) {
      uint32_t pattern = (0x9e3779b9u * uint32_t(i + 1)) ^ (pass ? 0xffffffffu : 0u);
      pattern = (pattern & ~1u) | pass;
      written.push_back(pattern & fields[i].value);
      h.write(fields[i].address, pattern);
    }
    for (size_t i = 0; i < fields.size(); ++i)
      h.expect_register(fields[i].address, written[i], std::string(fields[i].name) + " after every page register was written");
  }
  restore_page(h);
  expect_page_reset(h, "restored");
}

// unaligned addresses are not listed in the register map
ILM_TEST(register_unaligned) {
  for (uint32_t address : {0x001u, 0x002u, 0x003u, 0x00Du, 0x086u, 0x10Bu}) {
    if (h.read(address, true) != 0) h.fail("read of an unaligned address returned nonzero data");
    h.write(address, 0xffffffffu, 0xf, true);
  }
  h.expect_register(ILM_REG_STATUS, ILM_STATUS_RESET, "STATUS after unaligned writes");
  h.expect_register(ILM_REG_IRQ_STATUS, 0, "IRQ_STATUS after unaligned writes");
  h.expect_register(ILM_REG_GROUP_SIZE, 0, "GROUP_SIZE after unaligned writes");
  h.expect_register(ILM_REG_DESC_LO(0), 0, "DESC_LO[0] after unaligned writes");
}

ILM_TEST(interrupts_w1c) {
  const int n = h.config().prbs;

  // FRAMING from a stale block
  Slot first = plan_slot(h, small_slot(0, 0, n, 2, ILM_MOD_QAM16));
  commit_slot(h, first);
  std::vector<std::vector<Beat>> blocks = estimate_blocks(h, first);
  std::vector<Beat> stale = blocks[0];
  for (Beat& beat : stale) beat.user = (beat.user & 0xffff) | (uint32_t((first.tag + 128) & 0xff) << 16);
  push_block(h, stale);
  h.wait_until([&] { return h.ce.idle(); }, 2000, "the stale block");
  h.run(20);
  expect_framing(h, ILM_FRM_CE_STALE, "stale block");
  push_block(h, stale);
  h.wait_until([&] { return h.ce.idle(); }, 2000, "the stale block");
  h.run(20);

  // LATE_JOB with a short deadline
  h.write(ILM_REG_DEADLINE, 16);
  push_block(h, blocks[0]);
  h.run(400);
  if (!(h.read(ILM_REG_IRQ_STATUS) & ILM_IRQ_LATE_JOB))
    h.fail("LATE_JOB not raised 400 cycles after the first estimate beat with DEADLINE 16");
  h.expect_register(ILM_REG_LATE_TAG, uint32_t(first.tag), "LATE_TAG");

  Slot second = plan_slot(h, small_slot(1, 0, n, 1, ILM_MOD_QPSK));
  commit_slot(h, second);

  // MALFORMED from a refused commit of the last free page
  Slot third = plan_slot(h, small_slot(2, 0, n, 1, ILM_MOD_QPSK));
  program_slot(h, third);
  h.write(ILM_REG_GROUP_SIZE, 3);
  ilm::CommitResult refused = h.commit();
  if (refused.status != ilm::kCommitRefused || refused.first_reason != ilm::kMalGroup)
    h.fail("model does not refuse GROUP_SIZE 3 with reason GROUP");
  h.expect_register(ILM_REG_MAL_INFO, ILM_MAL_GROUP << ILM_MAL_INFO_REASON_SHIFT, "MAL_INFO of GROUP_SIZE 3");
  h.expect_register(ILM_REG_LAST_TAG, ILM_LAST_TAG_VALID | uint32_t(second.tag), "LAST_TAG after a refused commit");
  h.expect_register(ILM_REG_GROUP_SIZE, 3, "GROUP_SIZE kept by the refused page");
  h.write(ILM_REG_GROUP_SIZE, uint32_t(third.spec.group_code));
  ilm::CommitResult accepted = h.commit();
  if (accepted.status != ilm::kCommitOk) h.fail("model refuses the repaired page");
  third.tag = accepted.tag;
  h.expect_register(ILM_REG_LAST_TAG, ILM_LAST_TAG_VALID | uint32_t(third.tag), "LAST_TAG after the repair");

  // OVERFLOW with every page committed
  ilm::CommitResult overflow = h.commit();
  if (overflow.status != ilm::kCommitOverflow) h.fail("model does not report OVERFLOW with every page committed");
  h.expect_irq(ILM_IRQ_ALL, "every interrupt raised");

  // level follows IRQ_STATUS & IRQ_ENABLE
  for (uint32_t enable : {0x0u, 0x1u, 0x2u, 0x4u, 0x8u, 0xfu, 0x0u}) {
    h.write(ILM_REG_IRQ_ENABLE, enable);
    h.run(3);
    h.expect_irq(ILM_IRQ_ALL, "IRQ_ENABLE " + std::to_string(enable));
  }
  h.write(ILM_REG_IRQ_ENABLE, ILM_IRQ_ALL);

  // write one to clear
  h.write(ILM_REG_IRQ_STATUS, 0);
  h.expect_irq(ILM_IRQ_ALL, "write of zero");
  h.write(ILM_REG_IRQ_STATUS, ILM_IRQ_OVERFLOW);
  h.expect_irq(ILM_IRQ_ALL & ~ILM_IRQ_OVERFLOW, "OVERFLOW cleared");
  h.write(ILM_REG_IRQ_STATUS, 0xfffffff0u);
  h.expect_irq(ILM_IRQ_ALL & ~ILM_IRQ_OVERFLOW, "write of undefined bits");
  h.write(ILM_REG_IRQ_STATUS, ILM_IRQ_LATE_JOB | ILM_IRQ_MALFORMED);
  h.expect_irq(ILM_IRQ_FRAMING, "LATE_JOB and MALFORMED cleared");
  h.write(ILM_REG_IRQ_STATUS, ILM_IRQ_FRAMING, 0x3, true);
  h.expect_irq(ILM_IRQ_FRAMING, "partial-strobe clear");
  h.write(ILM_REG_IRQ_STATUS, ILM_IRQ_FRAMING);
  h.expect_irq(0, "FRAMING cleared");
  h.run(3);

  // LATE_JOB is raised once per slot
  h.write(ILM_REG_DEADLINE, ILM_DEADLINE_RESET);
  for (size_t b = 1; b < blocks.size(); ++b) push_block(h, blocks[b]);
  push_packets(h, symbol_packets(h, first));
  expect_slot_bits(h, first);
  push_estimates(h, second);
  push_packets(h, symbol_packets(h, second));
  expect_slot_bits(h, second);
  push_estimates(h, third);
  push_packets(h, symbol_packets(h, third));
  expect_slot_bits(h, third);
  h.finish();
  h.expect_irq(0, "after the three slots");
}

ILM_TEST(pages_and_commit) {
  enable_interrupts(h);

  // commit in the first cycle after reset
  h.reset(3);
  ilm::CommitResult empty = h.commit();
  if (empty.status != ilm::kCommitOk || empty.tag != 0) h.fail("model: first commit after reset is not tag 0");
  h.run(64);
  h.expect_register(ILM_REG_LAST_TAG, ILM_LAST_TAG_VALID, "LAST_TAG after the first commit");
  enable_interrupts(h);
  expect_status(h, status_word(ILM_PAGE_ACTIVE, ILM_PAGE_FREE, ILM_PAGE_FREE, 1, true, false, 0, 0),
                "empty slot after its commit");

  // two free pages: the write page takes writes and reads back
  expect_page_reset(h, "write page 1");
  Slot x = plan_slot(h, small_slot(3, 0, h.config().prbs, 2, ILM_MOD_QAM64));
  commit_slot(h, x);
  expect_status(h, status_word(ILM_PAGE_ACTIVE, ILM_PAGE_PENDING, ILM_PAGE_FREE, 2, true, true, 0, 1),
                "second slot pending");

  // one free page
  expect_page_reset(h, "write page 2");
  Slot y = plan_slot(h, small_slot(4, 4, 8, 1, ILM_MOD_QAM256));
  commit_slot(h, y);
  expect_status(h, status_word(ILM_PAGE_ACTIVE, ILM_PAGE_PENDING, ILM_PAGE_QUEUED, -1, true, true, 0, 1),
                "every page committed");
  h.expect_register(ILM_REG_PAGE_TAGS, 0x00020100u, "PAGE_TAGS with every page committed");

  // no free page
  h.write(ILM_REG_SYMBOL_MAP, 0x8, 0xf, true);
  h.write(ILM_REG_DESC_LO(3), ILM_DESC_VALID, 0xf, true);
  if (h.read(ILM_REG_LLR_SCALE) != 0) h.fail("LLR_SCALE read without a write page is not zero");
  if (h.read(ILM_REG_DESC_LO(4)) != 0) h.fail("DESC_LO read without a write page is not zero");
  ilm::CommitResult overflow = h.commit();
  if (overflow.status != ilm::kCommitOverflow) h.fail("model: commit without a write page is not OVERFLOW");
  h.expect_irq(ILM_IRQ_OVERFLOW, "commit without a write page");
  h.clear_irq(ILM_IRQ_OVERFLOW);
  h.expect_register(ILM_REG_LAST_TAG, ILM_LAST_TAG_VALID | 2, "LAST_TAG after OVERFLOW");
  expect_status(h, status_word(ILM_PAGE_ACTIVE, ILM_PAGE_PENDING, ILM_PAGE_QUEUED, -1, true, true, 0, 1),
                "after OVERFLOW");

  // the first slot's estimates free page 0
  push_estimates(h, x);
  h.wait_until([&] { return h.ce.idle(); }, 200000, "the second slot's estimates");
  wait_write_page(h, 200000);
  expect_status(h, status_word(ILM_PAGE_FREE, ILM_PAGE_ACTIVE, ILM_PAGE_PENDING, 0, true, true, 1, 2),
                "after the first swap with data");
  expect_page_reset(h, "freed page 0");

  // page 1 comes back clean after its slot
  Slot z = plan_slot(h, small_slot(5, 8, 16, 3, ILM_MOD_QAM16));
  commit_slot(h, z);
  push_packets(h, symbol_packets(h, x));
  expect_slot_bits(h, x);
  push_estimates(h, y);
  push_packets(h, symbol_packets(h, y));
  expect_slot_bits(h, y);
  wait_write_page(h, 400000);
  const uint32_t status = h.read(ILM_REG_STATUS);
  if (((status & ILM_STATUS_WRITE_PAGE_MASK) >> ILM_STATUS_WRITE_PAGE_SHIFT) != 1)
    h.fail("write page after the third slot went active is not page 1");
  expect_page_reset(h, "freed page 1");

  push_estimates(h, z);
  push_packets(h, symbol_packets(h, z));
  expect_slot_bits(h, z);
  h.finish();
  h.expect_irq(0, "after the slots");
}

namespace {

struct MalformedCase {
  const char* name;
  int group_code;
  std::vector<std::pair<int, ilm::Descriptor>> extra;
  uint16_t mask;
  int index;
  int reason;
};

ilm::Descriptor downlink(int start, int count, int layers) {
  ilm::Descriptor desc = uplink_ue(start, count, layers, 3);
  desc.dir = ILM_DIR_DL;
  return desc;
}


}  // namespace

ILM_TEST(malformed_descriptors) {
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.0, 0, 0);
  const int n = h.config().prbs;
  const int lmax = h.config().layers;
  const int q = n / 4;

  ilm::Descriptor bad_code = uplink_ue(0, q, 2, ILM_MOD_QPSK);
  bad_code.layer_code[1] = 5;
  ilm::Descriptor zero_code = uplink_ue(0, q, 3, ILM_MOD_QPSK);
  zero_code.layer_code[2] = 0;
  ilm::Descriptor code_15 = uplink_ue(0, q, 1, 15);
  ilm::Descriptor ignored_code = uplink_ue(0, q, 1, ILM_MOD_QAM16);
  ignored_code.layer_code[1] = 9;
  ilm::Descriptor mod_and_mode = with_mode(bad_code, 3, 1);

  // the base UE at index 7 survives every case, on the upper half
  std::vector<MalformedCase> cases = {
      {"downlink with list size 1", 0, {{3, downlink(0, q, 2)}}, 1u << 3, 3, ILM_MAL_LIST},
      {"downlink layers before list", 0, {{5, downlink(0, q, 0)}}, 1u << 5, 5, ILM_MAL_LAYERS},
      {"zero layers", 0, {{0, uplink_ue(0, q, 0, 1)}}, 1u << 0, 0, ILM_MAL_LAYERS},
      {"too many layers", 0, {{1, uplink_ue(0, q, lmax + 1, 1)}}, 1u << 1, 1, ILM_MAL_LAYERS},
      {"fifteen layers", 0, {{2, uplink_ue(0, q, 15, 1)}}, 1u << 2, 2, ILM_MAL_LAYERS},
      {"code 5", 0, {{4, bad_code}}, 1u << 4, 4, ILM_MAL_MOD},
      {"code 0", 0, {{4, zero_code}}, 1u << 4, 4, ILM_MAL_MOD},
      {"code 15", 0, {{6, code_15}}, 1u << 6, 6, ILM_MAL_MOD},
      {"code above layers ignored", 0, {{6, ignored_code}}, 0, 0, ILM_MAL_NONE},
      {"mod before mode", 0, {{8, mod_and_mode}}, 1u << 8, 8, ILM_MAL_MOD},
      {"mode 3", 0, {{9, with_mode(uplink_ue(0, q, 1, 2), 3, 1)}}, 1u << 9, 9, ILM_MAL_MODE},
      {"list 0", 0, {{10, with_mode(uplink_ue(0, q, 1, 2), 0, 0)}}, 1u << 10, 10, ILM_MAL_LIST},
      {"list 9", 0, {{11, with_mode(uplink_ue(0, q, 1, 2), 2, 9)}}, 1u << 11, 11, ILM_MAL_LIST},
      {"count 0", 0, {{12, uplink_ue(0, 0, 1, 2)}}, 1u << 12, 12, ILM_MAL_RANGE},
      {"past the carrier", 0, {{13, uplink_ue(n - 2, 4, 1, 2)}}, 1u << 13, 13, ILM_MAL_RANGE},
      {"start outside", 0, {{14, uplink_ue(n + 6, 1, 1, 2)}}, 1u << 14, 14, ILM_MAL_RANGE},
      {"range before align", ILM_GROUP_SIZE_4, {{15, uplink_ue(5, 0, 1, 2)}}, 1u << 15, 15, ILM_MAL_RANGE},
      {"start misaligned", ILM_GROUP_SIZE_4, {{0, uplink_ue(2, 4, 1, 2)}}, 1u << 0, 0, ILM_MAL_ALIGN},
      {"count misaligned", ILM_GROUP_SIZE_2, {{1, uplink_ue(0, 3, 1, 2)}}, 1u << 1, 1, ILM_MAL_ALIGN},
      {"overlap", 0, {{2, uplink_ue(0, q, 1, 1)}, {3, uplink_ue(2, q, 1, 1)}}, 1u << 3, 3, ILM_MAL_OVERLAP},
      {"overlap of a lower index", 0, {{4, uplink_ue(2, q, 1, 1)}, {8, uplink_ue(0, q, 1, 1)}}, 1u << 8, 8,
       ILM_MAL_OVERLAP},
      {"overlap of a dropped one", 0, {{0, with_mode(uplink_ue(0, 2 * q, 1, 1), 3, 1)}, {1, uplink_ue(q, q, 1, 2)}},
       1u << 0, 0, ILM_MAL_MODE},
      {"cosched mode", 0, {{2, uplink_ue(0, q, 1, 1)}, {5, with_mode(uplink_ue(0, q, 1, 1), 1, 1)}}, 1u << 5, 5,
       ILM_MAL_COSCHED},
      {"cosched list", 0, {{2, with_mode(uplink_ue(0, q, 1, 1), 1, 2)}, {6, with_mode(uplink_ue(0, q, 1, 1), 1, 3)}},
       1u << 6, 6, ILM_MAL_COSCHED},
      {"layer sum", 0, {{1, uplink_ue(0, q, lmax - 1, 1)}, {9, uplink_ue(0, q, 2, 3)}}, 1u << 9, 9,
       ILM_MAL_LAYER_SUM},
      {"full group", 0, {{1, uplink_ue(0, q, lmax - 1, 1)}, {9, uplink_ue(0, q, 1, 3)}}, 0, 0, ILM_MAL_NONE},
  };

  for (const MalformedCase& test : cases) {
    SlotSpec spec = spec_with(uplink_map(4, 1), test.group_code);
    spec.snr_db = 38;
    for (const auto& item : test.extra) spec.descriptors.push_back(item);
    add_ue(spec, 7, uplink_ue(2 * q, n - 2 * q, 1, ILM_MOD_QAM16));
    spec.expect_drop_mask = test.mask;
    spec.expect_first_reason = test.mask ? test.reason : -1;
    const uint32_t mal_before = h.read(ILM_REG_MAL_INFO);
    wait_write_page(h, 400000);
    h.log(std::string("case ") + test.name);
    Slot slot = start_slot(h, spec);
    if (!test.mask) h.expect_register(ILM_REG_MAL_INFO, mal_before, std::string(test.name) + ": MAL_INFO kept");
  }

  // every reason in one commit
  SlotSpec all = spec_with(uplink_map(1, 2), ILM_GROUP_SIZE_2);
  all.snr_db = 38;
  add_ue(all, 0, uplink_ue(0, 4, 1, ILM_MOD_QPSK));
  add_ue(all, 1, downlink(0, 4, 0));
  add_ue(all, 2, uplink_ue(0, 4, 0, 1));
  add_ue(all, 3, uplink_ue(0, 4, lmax + 1, 1));
  add_ue(all, 4, mod_and_mode);
  add_ue(all, 5, with_mode(uplink_ue(0, 4, 1, 1), 3, 1));
  add_ue(all, 6, with_mode(uplink_ue(0, 4, 1, 1), 0, 0));
  add_ue(all, 7, with_mode(uplink_ue(0, 4, 1, 1), 0, 9));
  add_ue(all, 8, uplink_ue(4, 0, 1, 1));
  add_ue(all, 9, uplink_ue(n - 4, 6, 1, 1));
  add_ue(all, 10, uplink_ue(5, 2, 1, 1));
  add_ue(all, 11, uplink_ue(4, 3, 1, 1));
  add_ue(all, 12, uplink_ue(2, 4, 1, 1));
  add_ue(all, 13, with_mode(uplink_ue(0, 4, 1, 1), 1, 1));
  add_ue(all, 14, uplink_ue(0, 4, lmax, 1));
  add_ue(all, 15, uplink_ue(8, 4, 2, ILM_MOD_QAM64));
  all.expect_drop_mask = 0x7ffe;
  all.expect_first_reason = ILM_MAL_LAYERS;
  wait_write_page(h, 400000);
  start_slot(h, all);
  h.finish();
  h.expect_irq(0, "after the malformed commits");
}

ILM_TEST(malformed_page) {
  enable_interrupts(h);
  const int n = h.config().prbs;

  struct Refusal {
    const char* name;
    uint32_t map;
    uint32_t group;
    int reason;
  };
  uint8_t reserved[ILM_NUM_SYMBOLS] = {ILM_SYM_UL, ILM_SYM_UL, 3};
  uint8_t ul_first[ILM_NUM_SYMBOLS] = {0, ILM_SYM_UL, 0, ILM_SYM_DL};
  const Refusal refusals[] = {
      {"reserved symbol kind", ilm_symbol_map(reserved), 0, ILM_MAL_SYMMAP},
      {"uplink before downlink", ilm_symbol_map(ul_first), 0, ILM_MAL_SYMMAP},
      {"GROUP_SIZE 3", uplink_map(0, 2), 3, ILM_MAL_GROUP},
  };

  SlotSpec spec = spec_with(uplink_map(0, 2), 0);
  add_ue(spec, 2, uplink_ue(0, n, 2, ILM_MOD_QAM16));
  spec.snr_db = 36;
  for (const Refusal& refusal : refusals) {
    Slot slot = plan_slot(h, spec);
    program_slot(h, slot);
    h.write(ILM_REG_SYMBOL_MAP, refusal.map);
    h.write(ILM_REG_GROUP_SIZE, refusal.group);
    const uint32_t status = h.read(ILM_REG_STATUS);
    const uint32_t last_tag = h.read(ILM_REG_LAST_TAG);
    ilm::CommitResult result = h.commit();
    if (result.status != ilm::kCommitRefused || result.first_reason != refusal.reason)
      h.fail(std::string(refusal.name) + ": model result " + std::to_string(result.status) + " reason " +
             std::to_string(result.first_reason));
    h.expect_irq(ILM_IRQ_MALFORMED, refusal.name);
    h.expect_register(ILM_REG_MAL_INFO, uint32_t(refusal.reason) << ILM_MAL_INFO_REASON_SHIFT,
                      std::string(refusal.name) + ": MAL_INFO");
    h.expect_register(ILM_REG_STATUS, status, std::string(refusal.name) + ": STATUS unchanged");
    h.expect_register(ILM_REG_LAST_TAG, last_tag, std::string(refusal.name) + ": LAST_TAG unchanged");
    h.expect_register(ILM_REG_SYMBOL_MAP, refusal.map, std::string(refusal.name) + ": SYMBOL_MAP kept");
    h.expect_register(ILM_REG_GROUP_SIZE, refusal.group, std::string(refusal.name) + ": GROUP_SIZE kept");
    h.expect_register(ILM_REG_DESC_LO(2), ilm_desc_lo(0, n, 2, 0, 1, 0, 1), std::string(refusal.name) + ": DESC_LO kept");
    h.clear_irq(ILM_IRQ_MALFORMED);

    // the same page, repaired, commits with its descriptors
    h.write(ILM_REG_SYMBOL_MAP, spec.symbol_map);
    h.write(ILM_REG_GROUP_SIZE, 0);
    ilm::CommitResult repaired = h.commit();
    if (repaired.status != ilm::kCommitOk) h.fail(std::string(refusal.name) + ": model refuses the repaired page");
    slot.tag = repaired.tag;
    h.expect_register(ILM_REG_LAST_TAG, ILM_LAST_TAG_VALID | uint32_t(slot.tag), "LAST_TAG after the repair");
    push_estimates(h, slot);
    push_packets(h, symbol_packets(h, slot));
    expect_slot_bits(h, slot);
    wait_write_page(h, 400000);
  }

  // downlink symbols ahead of uplink ones are legal, and with no downlink UE they leave as zeros
  uint8_t mixed[ILM_NUM_SYMBOLS] = {ILM_SYM_DL, ILM_SYM_DL, ILM_SYM_DL, 0, ILM_SYM_UL, ILM_SYM_UL};
  SlotSpec special = spec;
  special.symbol_map = ilm_symbol_map(mixed);
  start_pair(h, special, DlSpec{});
  h.finish();
  h.expect_irq(0, "after the repaired pages");
}

ILM_TEST(late_job) {
  enable_interrupts(h);
  const int n = h.config().prbs;
  h.ce.set_gaps(0.3, 6);

  // a short deadline makes the first slot late
  SlotSpec first_spec = spec_with(uplink_map(2, 2), ILM_GROUP_SIZE_1);
  add_ue(first_spec, 0, uplink_ue(0, n, 2, ILM_MOD_QAM16));
  first_spec.snr_db = 36;
  Slot first = plan_slot(h, first_spec);
  commit_slot(h, first);
  h.write(ILM_REG_DEADLINE, 30);
  std::vector<std::vector<Beat>> blocks = estimate_blocks(h, first);
  for (int b = 0; b < 3; ++b) push_block(h, blocks[b]);
  h.wait_until([&] { return h.ce.idle(); }, 5000, "three estimate blocks");
  h.run(300);
  h.expect_irq(ILM_IRQ_LATE_JOB, "jobs not retired 30 cycles after the first estimate beat");
  h.expect_register(ILM_REG_LATE_TAG, uint32_t(first.tag), "LATE_TAG");
  h.clear_irq(ILM_IRQ_LATE_JOB);

  // a mode and allocation change committed while the first slot is late
  SlotSpec second_spec = spec_with(uplink_map(5, 3), ILM_GROUP_SIZE_2);
  add_ue(second_spec, 5, with_mode(uplink_ue(0, n / 2, 1, ILM_MOD_QAM64), ILM_MODE_DF, 4));
  add_ue(second_spec, 6, with_mode(uplink_ue(0, n / 2, 2, ILM_MOD_QPSK), ILM_MODE_DF, 4));
  add_ue(second_spec, 9, with_mode(uplink_mixed(n / 2, n / 2, {ILM_MOD_QAM256, ILM_MOD_QAM16, ILM_MOD_QPSK}), ILM_MODE_CHASE, 8));
  second_spec.snr_db = 38;
  Slot second = plan_slot(h, second_spec);
  commit_slot(h, second);
  h.write(ILM_REG_DEADLINE, ILM_DEADLINE_RESET);

  for (size_t b = 3; b < blocks.size(); ++b) push_block(h, blocks[b]);
  push_packets(h, symbol_packets(h, first));
  expect_slot_bits(h, first);
  push_estimates(h, second);
  push_packets(h, symbol_packets(h, second));
  expect_slot_bits(h, second);
  wait_active(h, second.tag, 400000);
  h.expect_irq(0, "LATE_JOB raised once for the late slot, and not for the next");
  h.expect_register(ILM_REG_LATE_TAG, uint32_t(first.tag), "LATE_TAG kept");

  // a DEADLINE write while the slot is timed takes effect
  SlotSpec third_spec = spec_with(uplink_map(0, 2), ILM_GROUP_SIZE_4);
  add_ue(third_spec, 11, uplink_ue(0, n, 1, ILM_MOD_QAM64));
  third_spec.snr_db = 36;
  Slot third = plan_slot(h, third_spec);
  commit_slot(h, third);
  h.write(ILM_REG_DEADLINE, 1000000);
  blocks = estimate_blocks(h, third);
  push_block(h, blocks[0]);
  h.wait_until([&] { return h.ce.idle(); }, 400000, "the third slot's first block");
  h.run(300);
  h.expect_irq(0, "before the DEADLINE write");
  h.write(ILM_REG_DEADLINE, 50);
  h.run(8);
  h.expect_irq(ILM_IRQ_LATE_JOB, "after DEADLINE was lowered below the running count");
  h.expect_register(ILM_REG_LATE_TAG, uint32_t(third.tag), "LATE_TAG of the third slot");
  h.clear_irq(ILM_IRQ_LATE_JOB);
  h.write(ILM_REG_DEADLINE, ILM_DEADLINE_RESET);
  for (size_t b = 1; b < blocks.size(); ++b) push_block(h, blocks[b]);
  push_packets(h, symbol_packets(h, third));
  expect_slot_bits(h, third);
  h.finish();
  h.expect_irq(0, "after the third slot");
}

namespace {

// offsets and reset values as doc/interface.rst lists them, beside the header's definitions
struct MapEntry {
  std::string name;
  uint32_t document_address;
  uint32_t document_reset;
  uint32_t header_address;
  uint32_t header_reset;
};

std::vector<MapEntry> page_map() {
  std::vector<MapEntry> map = {
      {"SYMBOL_MAP", 0x080, 0, ILM_REG_SYMBOL_MAP, ILM_SYMBOL_MAP_RESET},
      {"GROUP_SIZE", 0x084, 0, ILM_REG_GROUP_SIZE, ILM_GROUP_SIZE_RESET},
      {"SIGMA", 0x088, 0, ILM_REG_SIGMA, ILM_SIGMA_RESET},
      {"ALPHA", 0x08C, 0, ILM_REG_ALPHA, ILM_ALPHA_RESET},
      {"LLR_SCALE", 0x090, 256, ILM_REG_LLR_SCALE, ILM_LLR_SCALE_RESET},
      {"DL_SCALE", 0x094, 32768, ILM_REG_DL_SCALE, ILM_DL_SCALE_RESET},
      {"POWER_LIMIT", 0x098, 65535, ILM_REG_POWER_LIMIT, ILM_POWER_LIMIT_RESET},
  };
  for (uint32_t n = 0; n < 16; ++n) {
    const std::string index = "[" + std::to_string(n) + "]";
    map.push_back({"DESC_LO" + index, 0x100 + 8 * n, 0, ILM_REG_DESC_LO(n), ILM_DESC_LO_RESET});
    map.push_back({"DESC_HI" + index, 0x104 + 8 * n, 0, ILM_REG_DESC_HI(n), ILM_DESC_HI_RESET});
  }
  return map;
}

std::vector<MapEntry> register_map(Harness& h) {
  const ilm::Config& cfg = h.config();
  const ilm::Config ref = ilm::cfg_ref();
  const bool reference = cfg.ports == ref.ports && cfg.layers == ref.layers && cfg.prbs == ref.prbs;
  const uint32_t config_document = h.wide() ? 0x24223040u : reference ? 0x14222820u : 0x14030408u;
  const uint32_t config_header = ilm_config(uint32_t(cfg.ports), uint32_t(cfg.layers), uint32_t(cfg.prbs),
                                            uint32_t(cfg.ues), uint32_t(cfg.qr_lanes));
  std::vector<MapEntry> map = {
      {"ID", 0x000, 0x494C4D10u, ILM_REG_ID, ILM_ID_VALUE},
      {"CONFIG", 0x004, config_document, ILM_REG_CONFIG, config_header},
      {"CTRL", 0x008, 0, ILM_REG_CTRL, ILM_CTRL_RESET},
      {"STATUS", 0x00C, 0x00000100u, ILM_REG_STATUS, ILM_STATUS_RESET},
      {"IRQ_STATUS", 0x010, 0, ILM_REG_IRQ_STATUS, ILM_IRQ_STATUS_RESET},
      {"IRQ_ENABLE", 0x014, 0, ILM_REG_IRQ_ENABLE, ILM_IRQ_ENABLE_RESET},
      {"DEADLINE", 0x018, 64000, ILM_REG_DEADLINE, ILM_DEADLINE_RESET},
      {"IDLE_TIMEOUT", 0x01C, 368640, ILM_REG_IDLE_TIMEOUT, ILM_IDLE_TIMEOUT_RESET},
      {"MAL_INFO", 0x020, 0, ILM_REG_MAL_INFO, ILM_MAL_INFO_RESET},
      {"LATE_TAG", 0x024, 0, ILM_REG_LATE_TAG, ILM_LATE_TAG_RESET},
      {"LAST_TAG", 0x028, 0, ILM_REG_LAST_TAG, ILM_LAST_TAG_RESET},
      {"FRAMING_INFO", 0x02C, 0, ILM_REG_FRAMING_INFO, ILM_FRAMING_INFO_RESET},
      {"SFA_SAT", 0x030, 0, ILM_REG_SFA_SAT, ILM_SFA_SAT_RESET},
      {"LLR_CLIP", 0x034, 0, ILM_REG_LLR_CLIP, ILM_LLR_CLIP_RESET},
      {"TX_CLIP", 0x038, 0, ILM_REG_TX_CLIP, ILM_TX_CLIP_RESET},
      {"WEIGHT_SAT", 0x03C, 0, ILM_REG_WEIGHT_SAT, ILM_WEIGHT_SAT_RESET},
      {"PAGE_TAGS", 0x040, 0, ILM_REG_PAGE_TAGS, ILM_PAGE_TAGS_RESET},
      {"DETECT_SAT", 0x044, 0, ILM_REG_DETECT_SAT, ILM_DETECT_SAT_RESET},
      {"NEXT_TAG", 0x048, 0, ILM_REG_NEXT_TAG, ILM_NEXT_TAG_RESET},
  };
  for (const MapEntry& reg : page_map()) map.push_back(reg);
  return map;
}

void expect_header_matches(Harness& h, const std::vector<MapEntry>& map) {
  for (const MapEntry& reg : map) {
    char text[160];
    if (reg.header_address != reg.document_address) {
      std::snprintf(text, sizeof text, "ilm_regs.h places %s at 0x%03x, the register map at 0x%03x", reg.name.c_str(),
                    reg.header_address, reg.document_address);
      h.fail(text);
    }
    if (reg.header_reset != reg.document_reset) {
      std::snprintf(text, sizeof text, "ilm_regs.h resets %s to 0x%08x, the register map to 0x%08x", reg.name.c_str(),
                    reg.header_reset, reg.document_reset);
      h.fail(text);
    }
  }
}

void expect_map_reset(Harness& h, const std::vector<MapEntry>& map, const std::string& when) {
  for (const MapEntry& reg : map) h.expect_register(reg.document_address, reg.document_reset, when + " " + reg.name);
}

// values other than the reset value in every field of the write page, legal for a commit
void fill_page(Harness& h, uint32_t symbol_map, uint32_t group, uint32_t salt) {
  h.write(ILM_REG_SYMBOL_MAP, symbol_map);
  h.write(ILM_REG_GROUP_SIZE, group);
  h.write(ILM_REG_SIGMA, ilm_sigma(0x1234 + salt, -3));
  h.write(ILM_REG_ALPHA, ilm_sigma(0x4321 + salt, 5));
  h.write(ILM_REG_LLR_SCALE, 100 + salt);
  h.write(ILM_REG_DL_SCALE, 1000 + salt);
  h.write(ILM_REG_POWER_LIMIT, 4000 + salt);
  for (uint32_t n = 0; n < ILM_NUM_DESC; ++n) {
    const uint32_t pattern = 0x9e3779b9u * (n + 1 + 16 * salt);
    h.write(ILM_REG_DESC_LO(n), (pattern & ILM_DESC_LO_MASK & ~ILM_DESC_VALID) | 1u);
    h.write(ILM_REG_DESC_HI(n), pattern | 1u);
  }
}

void expect_not_reset(Harness& h, const MapEntry& reg, const std::string& when) {
  if (h.read(reg.document_address) == reg.document_reset)
    h.fail("test error: " + reg.name + " at its reset value " + when);
}

}  // namespace

// Every register of the map reads its reset value after the first reset, from random flops, and
// again after a second reset that lands with every page committed and most registers moved.
ILM_TEST(register_reset_values) {
  const std::vector<MapEntry> map = register_map(h);
  expect_header_matches(h, map);
  if (ILM_REG_PAGE_FIRST != 0x080 || ILM_REG_PAGE_LAST != 0x17C)
    h.fail("ilm_regs.h page register range differs from 0x080 to 0x17C");
  expect_map_reset(h, map, "after the first reset:");

  // LLR_CLIP from a slot at the largest LLR scale, which then stays active on page 0
  enable_interrupts(h);
  const int n = h.config().prbs;
  SlotSpec clipped = small_slot(3, 0, n, 2, ILM_MOD_QAM64);
  clipped.llr_scale = 4095;
  clipped.max_ber = 0.2;
  start_slot(h, clipped);
  h.drain(400000);
  h.check_counters();

  // pages 1 and 2 committed with every field moved, descriptor 1 dropped for LAYERS
  h.write(ILM_REG_IDLE_TIMEOUT, 4321);
  h.write(ILM_REG_NEXT_TAG, 0x5a);
  fill_page(h, uplink_map(0, 2), ILM_GROUP_SIZE_2, 0);
  h.write(ILM_REG_DESC_LO(0), ilm_desc_lo(0, uint32_t(n), 1, ILM_MODE_LMMSE, 1, ILM_DIR_UL, 1));
  h.write(ILM_REG_DESC_HI(0), ilm_desc_hi_uniform(ILM_MOD_QPSK, 1));
  h.write(ILM_REG_DESC_LO(1), ilm_desc_lo(0, uint32_t(n), 0, ILM_MODE_LMMSE, 1, ILM_DIR_UL, 1));
  for (const MapEntry& reg : page_map()) expect_not_reset(h, reg, "on page 1");
  const ilm::CommitResult pending = h.commit();
  if (pending.status != ilm::kCommitOk || pending.tag != 0x5a || pending.first_reason != ilm::kMalLayers)
    h.fail("model: page 1 is not committed as tag 0x5a with descriptor 1 dropped for LAYERS");
  fill_page(h, 1u << ILM_SYMBOL_MAP_SHIFT(0), ILM_GROUP_SIZE_4, 1);
  for (const MapEntry& reg : page_map()) expect_not_reset(h, reg, "on page 2");
  if (h.commit().status != ilm::kCommitOk) h.fail("model refuses page 2");

  // FRAMING from a stale block, LATE_JOB from the first block of the pending slot
  h.write(ILM_REG_DEADLINE, 16);
  push_block(h, raw_block(h, 0, ILM_DIR_UL, pending.tag - 1, 1));
  push_block(h, raw_block(h, 0, ILM_DIR_UL, pending.tag, 1));
  h.wait_until([&] { return h.ce.idle(); }, 2000, "the two estimate blocks");
  h.run(400);
  for (const MapEntry& reg : map) {
    const uint32_t address = reg.document_address;
    const bool moved = address != ILM_REG_ID && address != ILM_REG_CONFIG && address != ILM_REG_CTRL &&
                       (address < ILM_REG_SFA_SAT || address > ILM_REG_WEIGHT_SAT || address == ILM_REG_LLR_CLIP) &&
                       address != ILM_REG_DETECT_SAT && address < ILM_REG_PAGE_FIRST;
    if (moved) expect_not_reset(h, reg, "before the second reset");
  }

  // every map register back at reset, then pages 1 and 2 as each becomes the write page
  h.reset(5);
  expect_map_reset(h, map, "after the second reset:");
  for (int page = 1; page < int(ILM_NUM_PAGES); ++page) {
    if (h.commit().status != ilm::kCommitOk) h.fail("model refuses an empty page");
    const ilm::Status status = h.model().status();
    if (!status.write_page_valid || status.write_page != page)
      h.fail("model: write page " + std::to_string(status.write_page) + " after an empty commit, expected " +
             std::to_string(page));
    const uint32_t seen = h.read(ILM_REG_STATUS);
    if (!(seen & ILM_STATUS_WRITE_PAGE_VALID) ||
        (seen & ILM_STATUS_WRITE_PAGE_MASK) >> ILM_STATUS_WRITE_PAGE_SHIFT != uint32_t(page))
      h.fail("STATUS does not show page " + std::to_string(page) + " as the write page");
    expect_map_reset(h, page_map(), "page " + std::to_string(page) + " after the second reset:");
  }
}
