// =============================================================================
// kq_regmap.cpp : register and field names read from the register header
// =============================================================================

#include "kq_regmap.h"

#include <algorithm>
#include <cctype>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <functional>
#include <regex>
#include <sstream>

namespace kq {

namespace {

// Names with these endings are fields, reset values, limits or bases.
const char* const NotRegisters[] = {"_SHIFT", "_MASK", "_RESET", "_BASE",
                                    "_BASE0", "_SPAN", "_MAX",   "_MIN"};

bool ends_with(const std::string& text, const std::string& tail) {
  return text.size() >= tail.size() && text.compare(text.size() - tail.size(), tail.size(), tail) == 0;
}

bool starts_with(const std::string& text, const std::string& head) {
  return text.compare(0, head.size(), head) == 0;
}

std::string trim(const std::string& text) {
  const size_t first = text.find_first_not_of(" \t");
  if (first == std::string::npos) return "";
  return text.substr(first, text.find_last_not_of(" \t") - first + 1);
}

std::string hex(int64_t value) {
  char text[24];
  snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// =============================================================================
// Expressions of the header
// =============================================================================

struct Token {
  enum Kind { Number, Identifier, Operator, End } kind = End;
  std::string text;
  int64_t value = 0;
};

bool tokenize(const std::string& text, std::vector<Token>* tokens) {
  size_t position = 0;
  while (position < text.size()) {
    const char c = text[position];
    if (std::isspace(static_cast<unsigned char>(c))) {
      ++position;
    } else if (std::isdigit(static_cast<unsigned char>(c))) {
      size_t used = 0;
      Token token;
      token.kind = Token::Number;
      try {
        token.value = static_cast<int64_t>(std::stoull(text.substr(position), &used, 0));
      } catch (...) {
        return false;
      }
      position += used;
      while (position < text.size() && std::strchr("uUlL", text[position])) ++position;
      tokens->push_back(token);
    } else if (std::isalpha(static_cast<unsigned char>(c)) || c == '_') {
      size_t end = position;
      while (end < text.size() && (std::isalnum(static_cast<unsigned char>(text[end])) || text[end] == '_')) {
        ++end;
      }
      tokens->push_back({Token::Identifier, text.substr(position, end - position), 0});
      position = end;
    } else if (starts_with(text.substr(position), "<<") || starts_with(text.substr(position), ">>")) {
      tokens->push_back({Token::Operator, text.substr(position, 2), 0});
      position += 2;
    } else if (std::strchr("+-*/%&|^~(),", c)) {
      tokens->push_back({Token::Operator, std::string(1, c), 0});
      ++position;
    } else {
      return false;
    }
  }
  tokens->push_back({Token::End, "", 0});
  return true;
}

}  // namespace

// Recursive descent over one define body. Identifiers are parameters or
// other defines of the header.
class Evaluator {
 public:
  using Lookup = std::function<bool(const std::string&, const std::vector<int64_t>&, int64_t*)>;
  Evaluator(const std::vector<Token>& tokens, const std::map<std::string, int64_t>& params,
            Lookup lookup)
      : tokens_(tokens), params_(params), lookup_(std::move(lookup)) {}

  bool run(int64_t* value) {
    *value = binary(0);
    return ok_ && peek().kind == Token::End;
  }

 private:
  const Token& peek() const { return tokens_[std::min(position_, tokens_.size() - 1)]; }
  bool take(const std::string& text) {
    if (peek().kind == Token::Operator && peek().text == text) {
      ++position_;
      return true;
    }
    return false;
  }

  static int precedence(const std::string& text) {
    if (text == "|") return 1;
    if (text == "^") return 2;
    if (text == "&") return 3;
    if (text == "<<" || text == ">>") return 4;
    if (text == "+" || text == "-") return 5;
    if (text == "*" || text == "/" || text == "%") return 6;
    return 0;
  }

  int64_t binary(int level) {
    int64_t left = unary();
    while (ok_ && peek().kind == Token::Operator) {
      const std::string op = peek().text;
      const int rank = precedence(op);
      if (rank == 0 || rank <= level) break;
      ++position_;
      const int64_t right = binary(rank);
      if ((op == "/" || op == "%") && right == 0) {
        ok_ = false;
        return 0;
      }
      if (op == "|") left |= right;
      if (op == "^") left ^= right;
      if (op == "&") left &= right;
      if (op == "<<") left <<= right;
      if (op == ">>") left >>= right;
      if (op == "+") left += right;
      if (op == "-") left -= right;
      if (op == "*") left *= right;
      if (op == "/") left /= right;
      if (op == "%") left %= right;
    }
    return left;
  }

  int64_t unary() {
    if (take("-")) return -unary();
    if (take("+")) return unary();
    if (take("~")) return ~unary();
    return primary();
  }

  int64_t primary() {
    const Token token = peek();
    if (token.kind == Token::Number) {
      ++position_;
      return token.value;
    }
    if (take("(")) {
      const int64_t inner = binary(0);
      if (!take(")")) ok_ = false;
      return inner;
    }
    if (token.kind != Token::Identifier) {
      ok_ = false;
      return 0;
    }
    ++position_;
    if (params_.count(token.text)) return params_.at(token.text);
    std::vector<int64_t> arguments;
    if (take("(")) {
      if (!take(")")) {
        do {
          arguments.push_back(binary(0));
        } while (ok_ && take(","));
        if (!take(")")) ok_ = false;
      }
    }
    int64_t result = 0;
    if (!ok_) return 0;
    if (token.text == "UINT64_C" || token.text == "UINT32_C") {
      if (arguments.size() != 1) ok_ = false;
      return arguments.empty() ? 0 : arguments[0];
    }
    if (!lookup_(token.text, arguments, &result)) ok_ = false;
    return result;
  }

  const std::vector<Token>& tokens_;
  const std::map<std::string, int64_t>& params_;
  Lookup lookup_;
  size_t position_ = 0;
  bool ok_ = true;
};

bool RegisterMap::evaluate(const std::string& text, const std::map<std::string, int64_t>& params,
                           int64_t* value, int depth) const {
  std::vector<Token> tokens;
  if (depth > 16 || !tokenize(text, &tokens)) return false;
  auto lookup = [&](const std::string& name, const std::vector<int64_t>& arguments, int64_t* result) {
    const auto found = defines_.find(name);
    if (found == defines_.end()) return false;
    const Define& define = found->second;
    if (define.params.size() != arguments.size() || (!define.function && !arguments.empty())) {
      return false;
    }
    std::map<std::string, int64_t> inner;
    for (size_t index = 0; index < arguments.size(); ++index) inner[define.params[index]] = arguments[index];
    return evaluate(define.body, inner, result, depth + 1);
  };
  Evaluator evaluator(tokens, params, lookup);
  return evaluator.run(value);
}

// =============================================================================
// Loading
// =============================================================================

std::string RegisterMap::block_prefix(const std::string& define) const {
  std::string best;
  for (const auto& [name, block] : blocks_) {
    if (starts_with(define, "KQ_" + name + "_") && name.size() > best.size()) best = name;
  }
  return best;
}

bool RegisterMap::load(const std::string& path, std::string* error) {
  std::ifstream file(path);
  if (!file) {
    *error = "cannot open the register header " + path;
    return false;
  }
  path_ = path;

  // lines with continuations joined
  std::vector<std::string> lines;
  std::string text;
  std::string pending;
  while (std::getline(file, text)) {
    if (!text.empty() && text.back() == '\r') text.pop_back();
    if (!text.empty() && text.back() == '\\') {
      pending += text.substr(0, text.size() - 1) + " ";
      continue;
    }
    lines.push_back(pending + text);
    pending.clear();
  }

  // sections and defines
  static const std::regex ruler(R"(^\s*//\s*={10,}\s*$)");
  static const std::regex title(R"(^\s*//\s*(\S.*?)\s*$)");
  static const std::regex define(R"(^\s*#\s*define\s+(KQ_\w+)(\(([^)]*)\))?\s*(.*?)\s*$)");
  sections_.assign(1, "");
  for (size_t index = 0; index < lines.size(); ++index) {
    std::smatch match;
    if (index + 2 < lines.size() && std::regex_match(lines[index], ruler) &&
        std::regex_match(lines[index + 2], ruler) && std::regex_match(lines[index + 1], match, title)) {
      sections_.push_back(match[1]);
      index += 2;
      continue;
    }
    if (!std::regex_match(lines[index], match, define)) continue;
    Define item;
    item.name = match[1];
    item.function = match[2].matched;
    std::string params = match[3];
    std::replace(params.begin(), params.end(), ',', ' ');
    std::istringstream words(params);
    std::string param;
    while (words >> param) item.params.push_back(param);
    std::string body = match[4];
    body = trim(body.substr(0, std::min(body.find("//"), body.find("/*"))));
    item.body = body;
    item.section = sections_.size() - 1;
    defines_[item.name] = item;
  }

  // The register blocks follow the section of block bases and end at the
  // memory map.
  size_t first = 0;
  size_t last = 0;
  for (size_t index = 0; index < sections_.size(); ++index) {
    if (!first && starts_with(sections_[index], "Register blocks")) first = index;
    if (first && index > first && starts_with(sections_[index], "Memory map")) {
      last = index;
      break;
    }
  }
  if (!first || !last) {
    *error = path + " has no section 'Register blocks' followed by a section 'Memory map'";
    return false;
  }

  // blocks
  static const std::regex base_name(R"(^KQ_(\w+?)_BASE0?$)");
  for (const auto& [name, item] : defines_) {
    std::smatch match;
    if (item.section != first || item.function || !std::regex_match(name, match, base_name)) continue;
    Block block;
    block.name = match[1];
    int64_t value = 0;
    if (!evaluate(item.body, {}, &value, 0)) {
      *error = path + ": cannot evaluate " + name;
      return false;
    }
    block.base = static_cast<uint32_t>(value);
    const auto span = defines_.find("KQ_" + block.name + "_SPAN");
    if (span != defines_.end() && span->second.section == first) {
      if (!evaluate(span->second.body, {}, &value, 0) || value <= 0) {
        *error = path + ": cannot evaluate " + span->first;
        return false;
      }
      block.arrayed = true;
      block.span = static_cast<uint32_t>(value);
    }
    blocks_[block.name] = block;
  }
  if (blocks_.empty()) {
    *error = path + ": no block bases in section 'Register blocks'";
    return false;
  }
  std::vector<Block*> ordered;
  for (auto& [name, block] : blocks_) ordered.push_back(&block);
  std::sort(ordered.begin(), ordered.end(), [](const Block* a, const Block* b) { return a->base < b->base; });
  for (size_t index = 0; index < ordered.size(); ++index) {
    Block& block = *ordered[index];
    const uint64_t end = index + 1 < ordered.size() ? ordered[index + 1]->base : uint64_t{1} << 32;
    const uint64_t room = end - block.base;
    if (block.arrayed) {
      block.count = static_cast<uint32_t>(room / block.span);
      block.size = block.span;
    } else {
      block.size = static_cast<uint32_t>(std::min<uint64_t>(room, 0xffffffffu));
    }
  }

  // registers, by their own block prefix or the block of their section
  for (size_t section = first + 1; section < last; ++section) {
    std::vector<const Define*> found;
    std::map<std::string, int> votes;
    for (const auto& [name, item] : defines_) {
      if (item.section != section) continue;
      bool candidate = item.function;
      if (!item.function) {
        static const std::regex offset(R"(^0[xX][0-9a-fA-F]+[uU]?$)");
        candidate = std::regex_match(item.body, offset);
        for (const char* tail : NotRegisters) candidate = candidate && !ends_with(name, tail);
      }
      if (!candidate) continue;
      found.push_back(&item);
      const std::string prefix = block_prefix(name);
      if (!prefix.empty()) ++votes[prefix];
    }
    if (found.empty()) continue;
    std::string owner;
    for (const auto& [name, count] : votes) {
      if (owner.empty() || count > votes[owner]) owner = name;
    }
    if (owner.empty()) {
      std::string letters;
      for (char c : sections_[section]) {
        if (std::isalnum(static_cast<unsigned char>(c))) letters += static_cast<char>(std::toupper(c));
      }
      for (const auto& [name, block] : blocks_) {
        if (starts_with(letters, name) && name.size() > owner.size()) owner = name;
      }
    }
    if (owner.empty()) {
      *error = path + ": cannot tell the block of section '" + sections_[section] + "'";
      return false;
    }

    for (const Define* item : found) {
      Register reg;
      reg.define = item->name;
      reg.block = block_prefix(item->name);
      if (reg.block.empty()) reg.block = owner;
      reg.name = item->name.substr(starts_with(item->name, "KQ_" + reg.block + "_") ? reg.block.size() + 4 : 3);
      reg.section = section;
      reg.params = item->params.size();
      const Block& block = blocks_.at(reg.block);
      int64_t value = 0;
      if (!offset(reg, std::vector<int64_t>(reg.params, 0), &value)) {
        *error = path + ": cannot evaluate " + item->name;
        return false;
      }
      // A hex constant outside the block, such as a coefficient of one, is no register.
      if (!item->function && (value < 0 || value >= block.size || value % 4 != 0)) continue;
      const std::string key = reg.block + "." + reg.name;
      if (registers_.count(key)) {
        *error = path + ": " + key + " is defined twice";
        return false;
      }
      registers_[key] = reg;
    }
  }
  if (registers_.empty()) {
    *error = path + ": no registers between 'Register blocks' and 'Memory map'";
    return false;
  }
  return true;
}

// =============================================================================
// Names
// =============================================================================

bool RegisterMap::is_name(const std::string& text) {
  return !text.empty() && std::isupper(static_cast<unsigned char>(text[0])) &&
         text.find('.') != std::string::npos;
}

bool RegisterMap::parse_name(const std::string& text, Name* name, std::string* error) const {
  static const std::regex pattern(R"(^([A-Z][A-Z0-9_]*)((?:\[[^\]]*\])*)\.([A-Z][A-Z0-9_]*)((?:\[[^\]]*\])*)$)");
  std::smatch match;
  if (!std::regex_match(text, match, pattern)) {
    *error = "cannot read register name " + text + ", write BLOCK.REG or BLOCK[i].REG[j]";
    return false;
  }
  auto indices = [&](const std::string& list, std::vector<int64_t>* out) {
    static const std::regex item(R"(\[([^\]]*)\])");
    for (auto it = std::sregex_iterator(list.begin(), list.end(), item); it != std::sregex_iterator(); ++it) {
      const std::string digits = trim((*it)[1]);
      size_t used = 0;
      int64_t value = 0;
      try {
        value = std::stoll(digits, &used, 0);
      } catch (...) {
        used = 0;
      }
      if (digits.empty() || used != digits.size() || value < 0) {
        *error = "index [" + digits + "] of " + text + " is not a number";
        return false;
      }
      out->push_back(value);
    }
    return true;
  };
  name->block = match[1];
  name->reg = match[3];
  return indices(match[2], &name->block_index) && indices(match[4], &name->reg_index);
}

bool RegisterMap::offset(const Register& reg, const std::vector<int64_t>& index, int64_t* value) const {
  const Define& define = defines_.at(reg.define);
  std::map<std::string, int64_t> params;
  for (size_t position = 0; position < define.params.size(); ++position) {
    params[define.params[position]] = index.at(position);
  }
  return evaluate(define.body, params, value, 0);
}

bool RegisterMap::find(const std::string& text, const Block** block, const Register** reg,
                       std::string* error) const {
  Name name;
  if (!parse_name(text, &name, error)) return false;
  const auto found_block = blocks_.find(name.block);
  if (found_block == blocks_.end()) {
    std::string known;
    for (const auto& [key, item] : blocks_) known += (known.empty() ? "" : ", ") + key;
    *error = "unknown register block " + name.block + " in " + text + " (" + path_ + " has " + known + ")";
    return false;
  }
  const auto found_reg = registers_.find(name.block + "." + name.reg);
  if (found_reg == registers_.end()) {
    std::string known;
    for (const auto& [key, item] : registers_) {
      if (item.block == name.block) known += (known.empty() ? "" : ", ") + item.name;
    }
    *error = "unknown register " + name.reg + " of block " + name.block + " in " + text + " (" +
             path_ + " has " + known + ")";
    return false;
  }
  *block = &found_block->second;
  *reg = &found_reg->second;
  return true;
}

bool RegisterMap::address(const std::string& text, uint32_t* address, std::string* error) const {
  const Block* block = nullptr;
  const Register* reg = nullptr;
  if (!find(text, &block, &reg, error)) return false;
  Name name;
  parse_name(text, &name, error);

  if (name.block_index.size() != (block->arrayed ? 1u : 0u)) {
    *error = block->arrayed ? text + ": block " + block->name + " takes one index"
                            : text + ": block " + block->name + " takes no index";
    return false;
  }
  if (block->arrayed && name.block_index[0] >= block->count) {
    *error = text + ": index " + std::to_string(name.block_index[0]) + " of block " + block->name +
             " is past its " + std::to_string(block->count) + " instances";
    return false;
  }
  if (name.reg_index.size() != reg->params) {
    *error = text + ": " + reg->name + " takes " + std::to_string(reg->params) + " index" +
             (reg->params == 1 ? "" : "es");
    return false;
  }

  int64_t value = 0;
  if (!offset(*reg, name.reg_index, &value)) {
    *error = text + ": cannot evaluate " + reg->define;
    return false;
  }
  bool outside = value < 0 || value >= block->size || value % 4 != 0;

  // An index past the end of an array that lands on another register
  const bool indexed = std::any_of(name.reg_index.begin(), name.reg_index.end(),
                                   [](int64_t index) { return index != 0; });
  for (const auto& [key, other] : registers_) {
    if (!indexed || other.block != reg->block || &other == reg) continue;
    int64_t first = 0;
    if (offset(other, std::vector<int64_t>(other.params, 0), &first) && first == value) outside = true;
  }
  if (outside) {
    *error = text + ": index out of range (offset " + hex(value) + " in block " + block->name + ")";
    return false;
  }
  const uint64_t total = block->base + (block->arrayed ? block->span * name.block_index[0] : 0) +
                         static_cast<uint64_t>(value);
  *address = static_cast<uint32_t>(total);
  return true;
}

// =============================================================================
// Fields
// =============================================================================

bool RegisterMap::field(const std::string& text, const std::string& field, uint32_t* shift,
                        uint32_t* mask, std::string* error) const {
  const Block* block = nullptr;
  const Register* reg = nullptr;
  if (!find(text, &block, &reg, error)) return false;

  // own fields: KQ_<define>_<F> or KQ_<REG>_<F>
  std::vector<std::string> owners = {reg->define, "KQ_" + reg->name};
  bool own = false;
  for (const std::string& owner : owners) {
    for (const auto& [name, item] : defines_) {
      if (starts_with(name, owner + "_") && ends_with(name, "_SHIFT") &&
          defines_.count(name.substr(0, name.size() - 6) + "_MASK")) {
        own = true;
      }
    }
  }
  std::vector<std::string> candidates;
  for (const std::string& owner : owners) {
    if (defines_.count(owner + "_" + field + "_SHIFT") && defines_.count(owner + "_" + field + "_MASK")) {
      candidates.push_back(owner + "_" + field);
      break;
    }
  }

  // A register without fields of its own takes a shared group of its section,
  // such as the interrupt causes or the coefficient halves.
  if (candidates.empty() && !own) {
    for (const auto& [name, item] : defines_) {
      if (item.section != reg->section || !ends_with(name, "_" + field + "_SHIFT")) continue;
      const std::string base = name.substr(0, name.size() - 6);
      if (!defines_.count(base + "_MASK")) continue;
      std::string group = base.substr(3, base.size() - 3 - field.size() - 1);
      if (starts_with(group, reg->block + "_")) group = group.substr(reg->block.size() + 1);
      if (registers_.count(reg->block + "." + group)) continue;
      candidates.push_back(base);
    }
  }
  if (candidates.size() != 1) {
    *error = candidates.empty() ? "register " + text + " has no field " + field + " in " + path_
                                : "field " + field + " of " + text + " is ambiguous in " + path_;
    return false;
  }
  int64_t shift_value = 0;
  int64_t mask_value = 0;
  if (!evaluate(defines_.at(candidates[0] + "_SHIFT").body, {}, &shift_value, 0) ||
      !evaluate(defines_.at(candidates[0] + "_MASK").body, {}, &mask_value, 0) || shift_value < 0 ||
      shift_value > 31 || mask_value <= 0 || mask_value > 0xffffffffll) {
    *error = "cannot evaluate field " + candidates[0] + " of " + text;
    return false;
  }
  *shift = static_cast<uint32_t>(shift_value);
  *mask = static_cast<uint32_t>(mask_value);
  return true;
}

// Named values such as KQ_CH_MODE_DC or KQ_RO_SENSE_CHARGE
bool RegisterMap::field_value(const std::string& text, const std::string& field,
                              const std::string& word, int64_t* value) const {
  const Block* block = nullptr;
  const Register* reg = nullptr;
  std::string error;
  if (word == "SHIFT" || word == "MASK" || !find(text, &block, &reg, &error)) return false;
  for (const std::string& name : {reg->define + "_" + field + "_" + word,
                                  "KQ_" + reg->block + "_" + field + "_" + word,
                                  "KQ_" + field + "_" + word}) {
    const auto found = defines_.find(name);
    if (found != defines_.end() && !found->second.function &&
        evaluate(found->second.body, {}, value, 0)) {
      return true;
    }
  }
  return false;
}

}  // namespace kq
