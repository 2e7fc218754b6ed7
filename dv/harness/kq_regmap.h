// =============================================================================
// kq_regmap.h : register and field names read from the register header
// =============================================================================

#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace kq {

class RegisterMap {
 public:
  bool load(const std::string& path, std::string* error);

  // BLOCK.REG or BLOCK[i].REG[j] to a byte address
  bool address(const std::string& name, uint32_t* address, std::string* error) const;

  // FIELD of a named register, and a value given as a number or by name
  bool field(const std::string& name, const std::string& field, uint32_t* shift, uint32_t* mask,
             std::string* error) const;
  bool field_value(const std::string& name, const std::string& field, const std::string& text,
                   int64_t* value) const;

  static bool is_name(const std::string& text);

 private:
  struct Define {
    std::string name;
    std::vector<std::string> params;
    std::string body;
    size_t section = 0;
    bool function = false;
  };
  struct Block {
    std::string name;
    uint32_t base = 0;
    uint32_t span = 0;
    uint32_t count = 1;
    uint32_t size = 0;
    bool arrayed = false;
  };
  struct Register {
    std::string define;
    std::string block;
    std::string name;
    size_t section = 0;
    size_t params = 0;
  };
  struct Name {
    std::string block;
    std::vector<int64_t> block_index;
    std::string reg;
    std::vector<int64_t> reg_index;
  };

  bool evaluate(const std::string& text, const std::map<std::string, int64_t>& params,
                int64_t* value, int depth) const;
  bool parse_name(const std::string& text, Name* name, std::string* error) const;
  bool find(const std::string& text, const Block** block, const Register** reg,
            std::string* error) const;
  bool offset(const Register& reg, const std::vector<int64_t>& index, int64_t* value) const;
  std::string block_prefix(const std::string& define) const;

  std::string path_;
  std::map<std::string, Define> defines_;
  std::map<std::string, std::pair<uint32_t, uint32_t>> fields_;
  std::map<std::string, Block> blocks_;
  std::map<std::string, Register> registers_;
  std::vector<std::string> sections_;
};

}  // namespace kq
