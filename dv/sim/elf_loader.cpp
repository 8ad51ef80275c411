#include <elf.h>

#include <cstring>
#include <fstream>
#include <iterator>
#include <vector>

#include "sim_memory.h"

namespace kok {

std::string load_elf(const std::string& path, PhysMem& mem, ElfImage& image) {
  std::ifstream file(path, std::ios::binary);
  if (!file) return "cannot open ELF " + path;
  std::vector<uint8_t> data((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (data.size() < sizeof(Elf64_Ehdr)) return "ELF too short: " + path;

  Elf64_Ehdr header;
  std::memcpy(&header, data.data(), sizeof header);
  if (std::memcmp(header.e_ident, ELFMAG, SELFMAG) != 0 || header.e_ident[EI_CLASS] != ELFCLASS64 ||
      header.e_machine != EM_RISCV)
    return "not a 64-bit RISC-V ELF: " + path;
  image.entry = header.e_entry;

  // LOADABLE SEGMENTS
  for (unsigned i = 0; i < header.e_phnum; i++) {
    Elf64_Phdr segment;
    uint64_t offset = header.e_phoff + uint64_t(i) * header.e_phentsize;
    if (offset + sizeof segment > data.size()) return "truncated program header in " + path;
    std::memcpy(&segment, data.data() + offset, sizeof segment);
    if (segment.p_type != PT_LOAD) continue;
    if (segment.p_offset + segment.p_filesz > data.size()) return "truncated segment in " + path;
    for (uint64_t b = 0; b < segment.p_memsz; b++)
      mem.write8(segment.p_paddr + b, b < segment.p_filesz ? data[segment.p_offset + b] : 0);
  }

  // TOHOST SYMBOL
  for (unsigned i = 0; i < header.e_shnum; i++) {
    Elf64_Shdr table;
    uint64_t offset = header.e_shoff + uint64_t(i) * header.e_shentsize;
    if (offset + sizeof table > data.size()) break;
    std::memcpy(&table, data.data() + offset, sizeof table);
    if (table.sh_type != SHT_SYMTAB) continue;
    Elf64_Shdr strings;
    std::memcpy(&strings, data.data() + header.e_shoff + uint64_t(table.sh_link) * header.e_shentsize,
                sizeof strings);
    for (uint64_t s = 0; s + sizeof(Elf64_Sym) <= table.sh_size; s += sizeof(Elf64_Sym)) {
      Elf64_Sym symbol;
      std::memcpy(&symbol, data.data() + table.sh_offset + s, sizeof symbol);
      const char* name = reinterpret_cast<const char*>(data.data() + strings.sh_offset + symbol.st_name);
      if (std::strcmp(name, "tohost") == 0) {
        image.tohost = symbol.st_value;
        image.has_tohost = true;
      }
    }
  }
  return "";
}

}  // namespace kok
