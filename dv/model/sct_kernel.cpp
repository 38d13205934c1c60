#include "sct_kernel.h"

#include <cstring>
#include <fstream>
#include <iterator>

namespace sct {

namespace {

// ELF32 LAYOUT
struct ElfHeader {
  uint8_t ident[16];
  uint16_t type;
  uint16_t machine;
  uint32_t version;
  uint32_t entry;
  uint32_t phoff;
  uint32_t shoff;
  uint32_t flags;
  uint16_t ehsize;
  uint16_t phentsize;
  uint16_t phnum;
  uint16_t shentsize;
  uint16_t shnum;
  uint16_t shstrndx;
};

struct ProgramHeader {
  uint32_t type;
  uint32_t offset;
  uint32_t vaddr;
  uint32_t paddr;
  uint32_t filesz;
  uint32_t memsz;
  uint32_t flags;
  uint32_t align;
};

struct SectionHeader {
  uint32_t name;
  uint32_t type;
  uint32_t flags;
  uint32_t addr;
  uint32_t offset;
  uint32_t size;
  uint32_t link;
  uint32_t info;
  uint32_t addralign;
  uint32_t entsize;
};

constexpr uint32_t kPtLoad = 1;
constexpr uint16_t kMachineRiscv = 243;

}  // namespace

uint32_t fill_word(uint32_t seed, uint32_t index) {
  uint32_t value = seed * 0x9E3779B9u + index * 0x85EBCA6Bu;
  value ^= value >> 15;
  value *= 0x2C1B3C6Du;
  value ^= value >> 12;
  return value;
}

bool load_kernel(const std::string& path, KernelImage& image, std::string& error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> bytes((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (bytes.size() < sizeof(ElfHeader)) {
    error = path + " is not an ELF file";
    return false;
  }
  ElfHeader header;
  std::memcpy(&header, bytes.data(), sizeof(header));
  if (std::memcmp(header.ident, "\x7f" "ELF", 4) != 0 || header.ident[4] != 1 ||
      header.machine != kMachineRiscv) {
    error = path + " is not a 32-bit RISC-V ELF file";
    return false;
  }
  image.entry = header.entry;

  // LOADABLE SEGMENTS
  for (int i = 0; i < header.phnum; i++) {
    ProgramHeader ph;
    std::memcpy(&ph, bytes.data() + header.phoff + static_cast<size_t>(i) * header.phentsize, sizeof(ph));
    if (ph.type != kPtLoad) continue;
    for (uint32_t k = 0; k < ph.memsz; k++) {
      uint8_t value = k < ph.filesz ? bytes[ph.offset + k] : 0;
      image.memory.write8(ph.paddr + k, value);
    }
  }

  // TEST DESCRIPTION
  SectionHeader names;
  std::memcpy(&names, bytes.data() + header.shoff + static_cast<size_t>(header.shstrndx) * header.shentsize,
              sizeof(names));
  bool found = false;
  for (int i = 0; i < header.shnum; i++) {
    SectionHeader sh;
    std::memcpy(&sh, bytes.data() + header.shoff + static_cast<size_t>(i) * header.shentsize, sizeof(sh));
    const char* name = reinterpret_cast<const char*>(bytes.data() + names.offset + sh.name);
    if (std::strcmp(name, ".sct_cfg") != 0) continue;
    found = true;
    for (uint32_t off = 0; off + sizeof(CfgRecord) <= sh.size; off += sizeof(CfgRecord)) {
      CfgRecord record;
      std::memcpy(&record, bytes.data() + sh.offset + off, sizeof(record));
      image.records.push_back(record);
    }
  }
  if (!found) {
    error = path + " has no .sct_cfg section";
    return false;
  }

  image.phases.emplace_back();
  for (const CfgRecord& r : image.records) {
    switch (r.type) {
      case CFG_LAUNCH: {
        Launch l;
        l.pc = r.arg[0];
        l.cta = r.arg[1];
        l.threads = r.arg[2];
        l.regs = r.arg[3];
        l.smem = r.arg[4];
        l.param = r.arg[5];
        image.phases.back().launches.push_back(l);
        break;
      }
      case CFG_PHASE:
        image.phases.emplace_back();
        break;
      case CFG_RDERR: image.read_errors.push_back(AddrRange{r.arg[0], r.arg[1], r.arg[2]}); break;
      case CFG_WRERR: image.write_errors.push_back(AddrRange{r.arg[0], r.arg[1], r.arg[2]}); break;
      case CFG_ATOMERR: image.atomic_errors.push_back(AddrRange{r.arg[0], r.arg[1], 0}); break;
      case CFG_RACY: image.racy.push_back(AddrRange{r.arg[0], r.arg[1], 0}); break;
      case CFG_EXPECT_WORD: image.expect_words.push_back(r); break;
      case CFG_EXPECT_DONE: image.expect_done.push_back(r); break;
      case CFG_COPY:
      case CFG_APB_WRITE:
        image.phases.back().actions.push_back(r);
        break;
      case CFG_POKE_ON_AR: image.pokes.push_back(r); break;
      case CFG_PERF_FMA:
      case CFG_PERF_COPY:
      case CFG_PERF_ALU:
      case CFG_PERF_SMEM:
      case CFG_PERF_MMA:
        image.perf.push_back(r);
        break;
      case CFG_EXPECT_REPLAY: image.expect_replays.push_back(r); break;
      case CFG_EXPECT_APB: image.expect_apb.push_back(r); break;
      case CFG_EXPECT_YIELDS: image.expect_yields.push_back(r); break;
      case CFG_SLOW_READ:
        if (r.arg[1] <= r.arg[0] || r.arg[3] < r.arg[2]) {
          error = "slow read record with an empty address or latency range";
          return false;
        }
        image.slow_reads.push_back(r);
        break;
      case CFG_SPIKE: image.spike_eligible = true; break;
      case CFG_FILL:
        for (uint32_t k = 0; k < r.arg[1] / 4; k++) image.memory.write32(r.arg[0] + 4 * k, fill_word(r.arg[2], k));
        break;
      default:
        error = "unknown .sct_cfg record type " + std::to_string(r.type);
        return false;
    }
  }
  return true;
}

}  // namespace sct
