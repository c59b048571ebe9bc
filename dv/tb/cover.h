#pragma once

namespace tb {

// counts a hit of the named cover point; the counts are written to ILM_COVER_FILE at exit
void cover_hit(const char* name);

}  // namespace tb
