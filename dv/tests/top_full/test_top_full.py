"""AP-full top-level tests"""

from tb import topsuite

topsuite.add_tests(globals(), topsuite.FULL)
