#include <bitset>
#include <cstdio>
#include <random>

#include "kt_acl_regs.h"
#include "kt_acl_rule.h"

namespace {

long failures;

void expect(bool ok, const char *what)
{
  if (!ok) {
    std::printf("ERROR %s\n", what);
    failures++;
  }
}

// NODE ROW, BIT BY BIT
std::bitset<39> node_bits(uint64_t row)
{
  std::bitset<39> bits;
  for (unsigned i = 0; i < 39; i++) bits[i] = (row >> i) & 1u;
  return bits;
}

void put(std::bitset<39> &bits, unsigned lsb, unsigned width, uint32_t value)
{
  for (unsigned i = 0; i < width; i++) bits[lsb + i] = (value >> i) & 1u;
}

// The field rules as listed for PSLVERR, block end included
bool inner_legal_by_list(uint32_t chunk, uint32_t shift, uint32_t width, uint32_t base, uint32_t level)
{
  if (level == 7) return false;
  if (chunk > 18) return false;
  if (width == 0 || width > 11) return false;
  if (shift + width > 16) return false;
  uint32_t size = 1u << width;
  if (base % size != 0) return false;
  return base + size <= 2048;
}

// RULE ROW, BIT BY BIT
using RuleBits = std::bitset<14 * 32>;

void put_wide(RuleBits &bits, unsigned lsb, unsigned width, uint64_t value)
{
  for (unsigned i = 0; i < width; i++) bits[lsb + i] = (value >> i) & 1u;
}

void put_addr(RuleBits &bits, unsigned lsb, const KtAclAddr &addr)
{
  put_wide(bits, lsb, 64, addr.low);
  put_wide(bits, lsb + 64, 64, addr.high);
}

RuleBits rule_bits_reference(const KtAclRule &rule)
{
  RuleBits bits;
  unsigned at = 0;
  put_addr(bits, at, rule.source);
  at += 128;
  put_addr(bits, at, rule.destination);
  at += 128;
  put_wide(bits, at, 8, rule.source_length);
  at += 8;
  put_wide(bits, at, 8, rule.destination_length);
  at += 8;
  put_wide(bits, at, 16, rule.source_port_low);
  at += 16;
  put_wide(bits, at, 16, rule.source_port_high);
  at += 16;
  put_wide(bits, at, 16, rule.destination_port_low);
  at += 16;
  put_wide(bits, at, 16, rule.destination_port_high);
  at += 16;
  put_wide(bits, at, 8, rule.protocol);
  at += 8;
  put_wide(bits, at, 1, rule.any_protocol);
  at += 1;
  put_wide(bits, at, 4, rule.port_mask);
  at += 4;
  put_wide(bits, at, 3, rule.l4_states);
  at += 3;
  put_wide(bits, at, 2, rule.versions);
  at += 2;
  put_wide(bits, at, 16, rule.priority);
  at += 16;
  put_wide(bits, at, 16, rule.rule_id);
  at += 16;
  put_wide(bits, at, 8, rule.action);
  return bits;
}

void put_addr_words(uint32_t words[KA_RULE_WORDS], uint32_t lsb, const KtAclAddr &addr)
{
  ka_row_put(words, lsb, 32, static_cast<uint32_t>(addr.low));
  ka_row_put(words, lsb + 32, 32, static_cast<uint32_t>(addr.low >> 32));
  ka_row_put(words, lsb + 64, 32, static_cast<uint32_t>(addr.high));
  ka_row_put(words, lsb + 96, 32, static_cast<uint32_t>(addr.high >> 32));
}

RuleBits rule_bits_header(const KtAclRule &rule)
{
  uint32_t words[KA_RULE_WORDS] = {};
  put_addr_words(words, KA_RULE_SADDR_LSB, rule.source);
  put_addr_words(words, KA_RULE_DADDR_LSB, rule.destination);
  ka_row_put(words, KA_RULE_SLEN_LSB, 8, rule.source_length);
  ka_row_put(words, KA_RULE_DLEN_LSB, 8, rule.destination_length);
  ka_row_put(words, KA_RULE_SPORT_LO_LSB, 16, rule.source_port_low);
  ka_row_put(words, KA_RULE_SPORT_HI_LSB, 16, rule.source_port_high);
  ka_row_put(words, KA_RULE_DPORT_LO_LSB, 16, rule.destination_port_low);
  ka_row_put(words, KA_RULE_DPORT_HI_LSB, 16, rule.destination_port_high);
  ka_row_put(words, KA_RULE_PROTO_LSB, 8, rule.protocol);
  ka_row_put(words, KA_RULE_PROTO_ANY_LSB, 1, rule.any_protocol);
  ka_row_put(words, KA_RULE_PORT_MASK_LSB, 4, rule.port_mask);
  ka_row_put(words, KA_RULE_L4_STATES_LSB, 3, rule.l4_states);
  ka_row_put(words, KA_RULE_VERSIONS_LSB, 2, rule.versions);
  ka_row_put(words, KA_RULE_PRIORITY_LSB, 16, rule.priority);
  ka_row_put(words, KA_RULE_RULE_ID_LSB, 16, rule.rule_id);
  ka_row_put(words, KA_RULE_ACTION_LSB, 8, rule.action);
  RuleBits bits;
  for (unsigned w = 0; w < KA_RULE_WORDS; w++) put_wide(bits, 32 * w, 32, words[w]);
  return bits;
}

}  // namespace

int main()
{
  std::mt19937_64 random(1);
  long cases = 0;

  // OFFSETS AND FIELDS
  expect(KA_REG_ROOT_LO(1) == 0x028u && KA_REG_ROOT_HI(1) == 0x02Cu && KA_REG_RULE_WORD(13) == 0x0B4u,
         "root and rule word offsets");
  expect(KA_REG_COUNTER_LO(KA_CNT_COMMITS) == 0x140u && KA_REG_COUNTER_HI(KA_CNT_COMMITS) == 0x144u
           && KA_MAP_END == 0x148u,
         "counter offsets");
  expect(KA_FIELD_GET(KA_ID_VALUE, KA_ID_BLOCK) == 0x4B41u && KA_FIELD_GET(KA_ID_VALUE, KA_ID_MAJOR) == 1u
           && KA_FIELD_GET(KA_ID_VALUE, KA_ID_MINOR) == 2u,
         "ID fields");
  expect(KA_QUOTA_WORD(1, 2) == 0x9u && KA_NODE_INDEX_WORD(7, 2047) == 0x000707FFu, "quota and index words");
  expect((((uint64_t)KA_ROOT_HI_RESET << 32) | KA_ROOT_LO_RESET) == ka_node_leaf(0, 0, 0, 0),
         "root reset is an empty leaf");

  // NODE ROWS
  for (int i = 0; i < 100000; i++) {
    uint32_t chunk = random() & 0x1F, shift = random() & 0xF, width = random() & 0xF, base = random() & 0x7FF;
    std::bitset<39> inner;
    put(inner, 20, 5, chunk);
    put(inner, 16, 4, shift);
    put(inner, 12, 4, width);
    put(inner, 0, 11, base);
    expect(node_bits(ka_node_inner(chunk, shift, width, base)) == inner, "internal node packing");
    uint32_t count = random() & 3, slot0 = random() & 0x7FF, slot1 = random() & 0x7FF, slot2 = random() & 0x7FF;
    std::bitset<39> leaf;
    leaf[38] = true;
    put(leaf, 33, 2, count);
    put(leaf, 22, 11, slot2);
    put(leaf, 11, 11, slot1);
    put(leaf, 0, 11, slot0);
    uint64_t leaf_row = ka_node_leaf(count, slot0, slot1, slot2);
    expect(node_bits(leaf_row) == leaf, "leaf packing");
    expect((leaf_row >> 39) == 0 && KA_NODE_HI(leaf_row) >> 7 == 0, "node row width");
    cases++;
  }

  // NODE RULES, EXHAUSTIVE OVER THE CHECKED FIELDS
  long legal = 0;
  for (uint32_t level = 0; level <= 7; level++)
    for (uint32_t chunk = 0; chunk < 32; chunk++)
      for (uint32_t shift = 0; shift < 16; shift++)
        for (uint32_t width = 0; width < 16; width++)
          for (uint32_t base = 0; base < 2048; base += 1 + (base & 7)) {
            uint64_t row = ka_node_inner(chunk, shift, width, base);
            bool expected = inner_legal_by_list(chunk, shift, width, base, level);
            legal += expected;
            if (ka_node_accepted(row, level) != expected) {
              std::printf("ERROR node rule level %u chunk %u shift %u width %u base %u\n", level, chunk, shift,
                          width, base);
              failures++;
            }
          }
  expect(legal > 0, "some internal nodes are legal");
  expect(ka_node_accepted(ka_node_leaf(3, 2047, 2047, 2047), 7), "a leaf at level 7 is accepted");

  // RULE ROWS
  KtAclRule ones;
  ones.versions = 3;
  ones.source = ones.destination = KtAclAddr{~0ull, ~0ull};
  ones.source_length = ones.destination_length = 0xFF;
  ones.any_protocol = true;
  ones.protocol = 0xFF;
  ones.source_port_low = ones.destination_port_low = 0xFFFF;
  ones.port_mask = 0xF;
  ones.l4_states = 7;
  ones.priority = ones.rule_id = 0xFFFF;
  ones.action = 0xFF;
  RuleBits all = rule_bits_header(ones);
  expect(all.count() == 394, "rule fields cover 394 bits without overlap");
  bool above = false;
  for (unsigned i = KA_RULE_BITS; i < all.size(); i++) above |= all[i];
  expect(!above, "rule fields end below bit 429");

  for (int i = 0; i < 100000; i++) {
    KtAclRule rule;
    rule.versions = random() & 3;
    rule.source = KtAclAddr{random(), random()};
    rule.destination = KtAclAddr{random(), random()};
    rule.source_length = random() % 129;
    rule.destination_length = random() % 129;
    rule.any_protocol = random() & 1;
    rule.protocol = random();
    rule.source_port_low = random();
    rule.source_port_high = random();
    rule.destination_port_low = random();
    rule.destination_port_high = random();
    rule.port_mask = random() & 0xF;
    rule.l4_states = random() & 7;
    rule.priority = random();
    rule.rule_id = random();
    rule.action = random();
    if (rule_bits_header(rule) != rule_bits_reference(rule)) {
      std::printf("ERROR rule row %d packs differently\n", i);
      failures++;
    }
    cases++;
  }

  KtAclRule v4;
  v4.set_source_ipv4(0x0A000000u, 8);
  expect(v4.source.high == 0 && v4.source.low == 0x0A000000u && v4.source_length == 104, "IPv4 prefix in 128 bits");
  expect(!KtAclRule{}.has_port_range() && [] {
    KtAclRule rule;
    rule.destination_port_high = 22;
    return rule.has_port_range();
  }(), "port range detection");

  std::printf("acl headers: %ld random rows, %ld legal internal nodes, %ld failures\n", cases, legal, failures);
  return failures != 0;
}
